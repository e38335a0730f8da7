--timescale 1ps/1ps
-F ../../rtl/ard_ddrc.f
-F ../sva/sva.f
+incdir+../../rtl/include
+incdir+.
ard_tb_pkg.sv
ard_tb_ref_model.sv
ard_tb_axi_master.sv
ard_tb_apb.sv
ard_tb_dram.sv
tb.sv
