ard_csr.v
ard_csr_tset.v
ard_csr_mrw.v
ard_csr_cnt.v
ard_csr_ecc.v
ard_csr_cfg.v
../ecc/ard_ecc_log.v
