+incdir+../../../rtl/include
../../../rtl/lib/ard_ram_1r1w.v
-F ../../../rtl/axi/files.f
../../sva/ard_lib_sva.sv
../../sva/ard_axi_sva.sv
tb_axi.sv
