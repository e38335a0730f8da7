ard_ecc_dec.v
ard_ecc_enc.v
