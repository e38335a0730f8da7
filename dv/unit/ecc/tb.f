+incdir+../../../rtl/include
-F ../../../rtl/ecc/files.f
tb_ecc.sv
