+incdir+../../../rtl/include
-F ../../../rtl/ecc/files.f
../../../rtl/ecc/ard_ecc_log.v
../../sva/ard_ecc_scrub_sva.sv
tb_ecc.sv
