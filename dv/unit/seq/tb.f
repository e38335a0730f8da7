+incdir+../../../rtl/include
-F ../../../rtl/seq/files.f
../../sva/ard_seq_sva.sv
tb_seq.sv
