ard_bnk_cnt.v
ard_bnk.v
