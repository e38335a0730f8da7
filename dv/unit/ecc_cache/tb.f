+incdir+../../../rtl/include
-F ../../../rtl/ecc/files.f
../../../rtl/lib/ard_ram_1r1w.v
../../sva/ard_ecc_sva.sv
tb_ecc_cache.sv
