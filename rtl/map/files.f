ard_map_decode.v
ard_map_ecc_addr.v
ard_map.v
