+incdir+../../../rtl/include
-F ../../../rtl/txq/files.f
../../sva/ard_txq_sva.sv
tb_txq.sv
