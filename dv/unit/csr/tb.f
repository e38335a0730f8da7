+incdir+../../../rtl/include
-F ../../../rtl/csr/files.f
tb_csr.sv
../../sva/ard_csr_sva.sv
