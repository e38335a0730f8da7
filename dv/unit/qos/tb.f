+incdir+../../../rtl/include
-F ../../../rtl/qos/files.f
../../sva/ard_qos_sva.sv
../../sva/ard_qos_arb_sva.sv
../../sva/ard_qos_arb_bind.sv
tb_qos.sv
