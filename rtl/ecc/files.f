ard_ecc_dec.v
ard_ecc_enc.v
ard_ecc_chkq.v
ard_ecc_cache_ent.v
ard_ecc_cache_wbb.v
ard_ecc_cache_look.v
ard_ecc_cache_line.v
ard_ecc_cache.v
ard_ecc_scrub.v
ard_ecc.v
