ard_csr.v
ard_csr_tset.v
ard_csr_mrw.v
ard_csr_cnt.v
