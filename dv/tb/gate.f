--timescale 1ps/1ps
+incdir+../../rtl/include
+incdir+.
+define+ARD_GATE_NETLIST
../unit/lib/fakeregfile_128x64.v
ard_tb_pkg.sv
ard_tb_ref_model.sv
ard_tb_axi_master.sv
ard_tb_apb.sv
ard_tb_dram.sv
tb.sv
