../../../rtl/lib/ard_ram_1r1w.v
../../../rtl/lib/ard_sync.v
../../../rtl/lib/ard_rst_sync.v
../../sva/ard_lib_sva.sv
tb_lib_ram.sv
tb_lib.sv
