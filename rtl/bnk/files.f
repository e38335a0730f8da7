ard_bnk_cnt.v
ard_bnk_tmr.v
ard_bnk_load.v
ard_bnk_chk.v
ard_bnk_soon.v
ard_bnk_bank.v
ard_bnk_rank.v
ard_bnk.v
