+incdir+../../../rtl/include
-F ../../../rtl/sch/files.f
-F ../../../rtl/bnk/files.f
../../sva/ard_sch_sva.sv
../../sva/ard_bnk_sva.sv
../../sva/ard_sch_due_sva.sv
../../sva/ard_sch_turn_sva.sv
../../sva/ard_sch_turn_bind.sv
../../sva/ard_sch_offer_sva.sv
../../sva/ard_sch_offer_bind.sv
../../sva/ard_sch_aged_sva.sv
../../sva/ard_sch_aged_bind.sv
schbnk_due_bind.sv
schbnk_timing_chk.sv
tb_schbnk.sv
