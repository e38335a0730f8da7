[tasks]
bmc
cover
rt_bmc rt
rt_ref rt rule
rt_cover rt rule

[options]
bmc: mode bmc
bmc: depth 28
cover: mode cover
cover: depth 24
rt_bmc: mode bmc
rt_bmc: depth 21
rt_ref: mode bmc
rt_ref: depth 16
rt_cover: mode cover
rt_cover: depth 28

[engines]
smtbmc yices

[script]
~rt: read_slang --top fv_sch -I . ard_bnk_cnt.v ard_bnk_tmr.v ard_bnk_load.v ard_bnk_chk.v ard_bnk_soon.v ard_bnk.v ard_sch_pick.v ard_sch_any2.v ard_sch_col.v ard_sch_row.v ard_sch.v ard_sch_open_sva.sv ard_sch_due_sva.sv fv_sch.sv
rt_bmc: read_slang --top fv_sch -G QN=4 -G DUE_N=2 -G REF_ON=1 -G REF_RULE=0 -I . ard_bnk_cnt.v ard_bnk_tmr.v ard_bnk_load.v ard_bnk_chk.v ard_bnk_soon.v ard_bnk.v ard_sch_pick.v ard_sch_any2.v ard_sch_col.v ard_sch_row.v ard_sch.v ard_sch_open_sva.sv ard_sch_due_sva.sv fv_sch.sv
rule: read_slang --top fv_sch -G QN=4 -G DUE_N=2 -G REF_ON=1 -I . ard_bnk_cnt.v ard_bnk_tmr.v ard_bnk_load.v ard_bnk_chk.v ard_bnk_soon.v ard_bnk.v ard_sch_pick.v ard_sch_any2.v ard_sch_col.v ard_sch_row.v ard_sch.v ard_sch_open_sva.sv ard_sch_due_sva.sv fv_sch.sv
prep -top fv_sch

[files]
../../../rtl/include/ard_defs.vh
../fv_timing.vh
../../../rtl/bnk/ard_bnk_cnt.v
../../../rtl/bnk/ard_bnk_tmr.v
../../../rtl/bnk/ard_bnk_load.v
../../../rtl/bnk/ard_bnk_chk.v
../../../rtl/bnk/ard_bnk_soon.v
../../../rtl/bnk/ard_bnk.v
../../../rtl/sch/ard_sch_pick.v
../../../rtl/sch/ard_sch_any2.v
../../../rtl/sch/ard_sch_col.v
../../../rtl/sch/ard_sch_row.v
../../../rtl/sch/ard_sch.v
../../sva/ard_sch_open_sva.sv
../../sva/ard_sch_due_sva.sv
fv_sch.sv
