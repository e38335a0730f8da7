+incdir+include
lib/asap7/ard_ram_1r1w.v
lib/ard_sync.v
lib/ard_rst_sync.v
-F axi/files.f
-F map/files.f
-F qos/files.f
-F txq/files.f
-F sch/files.f
-F bnk/files.f
-F ref/files.f
-F phy/files.f
-F seq/files.f
-F ecc/files.f
-F dp/files.f
-F csr/files.f
top/ard_ddrc.v
