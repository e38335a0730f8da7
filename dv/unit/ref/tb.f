+incdir+../../../rtl/include
-F ../../../rtl/ref/files.f
../../sva/ard_ref_sva.sv
tb_ref.sv
