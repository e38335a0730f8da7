+incdir+../../../rtl/include
-F ../../../rtl/phy/files.f
../../sva/ard_phy_sva.sv
tb_phy.sv
