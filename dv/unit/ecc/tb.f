+incdir+../../../rtl/include
-F ../../../rtl/ecc/files.f
../../../rtl/ecc/ard_ecc_log.v
../../../rtl/ecc/ard_ecc_scrub.v
tb_ecc.sv
