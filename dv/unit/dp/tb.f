+incdir+../../../rtl/include
-F ../../../rtl/ecc/files.f
-F ../../../rtl/dp/files.f
../../sva/ard_dp_sva.sv
tb_dp.sv
