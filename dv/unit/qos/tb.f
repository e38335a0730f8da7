+incdir+../../../rtl/include
-F ../../../rtl/qos/files.f
../../sva/ard_qos_sva.sv
tb_qos.sv
