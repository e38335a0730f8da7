+incdir+../../../rtl/include
-F ../../../rtl/map/files.f
../../sva/ard_map_sva.sv
tb_map.sv
