[tasks]
bmc
cover
rt_bmc rt short deep
rt_deep rt short deep
rt_ref rt
rt_cover rt short

[options]
bmc: mode bmc
bmc: depth 28
cover: mode cover
cover: depth 24
# A read first falls due in step 4, and a clocked assertion reports a break one step late. Depth 28
# holds the shortest bound of the short set (21 cycles), and depth 35 the longest (28 cycles).
rt_bmc: mode bmc
rt_bmc: depth 28
rt_deep: mode bmc
rt_deep: depth 35
rt_ref: mode bmc
rt_ref: depth 16
rt_cover: mode cover
rt_cover: depth 14

[engines]
smtbmc yices

[script]
~rt: read_slang --top fv_sch -I . ard_bnk_cnt.v ard_bnk_tmr.v ard_bnk_load.v ard_bnk_chk.v ard_bnk_soon.v ard_bnk_bank.v ard_bnk_rank.v ard_bnk.v ard_sch_pick.v ard_sch_any2.v ard_sch_col.v ard_sch_row.v ard_sch.v ard_sch_open_sva.sv ard_sch_due_sva.sv fv_sch.sv
deep: read_slang --top fv_sch -G QN=4 -G DUE_N=2 -G REF_ON=1 -G REF_RULE=0 -G SHORT_SET=1 -G DEP_ON=1 -G BL32_ON=0 -I . ard_bnk_cnt.v ard_bnk_tmr.v ard_bnk_load.v ard_bnk_chk.v ard_bnk_soon.v ard_bnk_bank.v ard_bnk_rank.v ard_bnk.v ard_sch_pick.v ard_sch_any2.v ard_sch_col.v ard_sch_row.v ard_sch.v ard_sch_open_sva.sv ard_sch_due_sva.sv fv_sch.sv
rt_ref: read_slang --top fv_sch -G QN=4 -G DUE_N=2 -G REF_ON=1 -I . ard_bnk_cnt.v ard_bnk_tmr.v ard_bnk_load.v ard_bnk_chk.v ard_bnk_soon.v ard_bnk_bank.v ard_bnk_rank.v ard_bnk.v ard_sch_pick.v ard_sch_any2.v ard_sch_col.v ard_sch_row.v ard_sch.v ard_sch_open_sva.sv ard_sch_due_sva.sv fv_sch.sv
rt_cover: read_slang --top fv_sch -G QN=4 -G DUE_N=2 -G REF_ON=1 -G SHORT_SET=1 -G DEP_ON=1 -G BL32_ON=0 -G LONG_WAIT=6 -I . ard_bnk_cnt.v ard_bnk_tmr.v ard_bnk_load.v ard_bnk_chk.v ard_bnk_soon.v ard_bnk_bank.v ard_bnk_rank.v ard_bnk.v ard_sch_pick.v ard_sch_any2.v ard_sch_col.v ard_sch_row.v ard_sch.v ard_sch_open_sva.sv ard_sch_due_sva.sv fv_sch.sv
prep -top fv_sch

[files]
../../../rtl/include/ard_defs.vh
../fv_timing.vh
../../../rtl/bnk/ard_bnk_cnt.v
../../../rtl/bnk/ard_bnk_tmr.v
../../../rtl/bnk/ard_bnk_load.v
../../../rtl/bnk/ard_bnk_chk.v
../../../rtl/bnk/ard_bnk_soon.v
../../../rtl/bnk/ard_bnk_bank.v
../../../rtl/bnk/ard_bnk_rank.v
../../../rtl/bnk/ard_bnk.v
../../../rtl/sch/ard_sch_pick.v
../../../rtl/sch/ard_sch_any2.v
../../../rtl/sch/ard_sch_col.v
../../../rtl/sch/ard_sch_row.v
../../../rtl/sch/ard_sch.v
../../sva/ard_sch_open_sva.sv
../../sva/ard_sch_due_sva.sv
fv_sch.sv
