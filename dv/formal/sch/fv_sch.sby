[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 28
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

[script]
read_slang --top fv_sch -I . ard_bnk_cnt.v ard_bnk.v ard_sch_pick.v ard_sch_any2.v ard_sch_col.v ard_sch_row.v ard_sch.v ard_sch_fv_sva.sv fv_sch.sv
prep -top fv_sch

[files]
../../../rtl/include/ard_defs.vh
../../../rtl/bnk/ard_bnk_cnt.v
../../../rtl/bnk/ard_bnk.v
../../../rtl/sch/ard_sch_pick.v
../../../rtl/sch/ard_sch_any2.v
../../../rtl/sch/ard_sch_col.v
../../../rtl/sch/ard_sch_row.v
../../../rtl/sch/ard_sch.v
ard_sch_fv_sva.sv
fv_sch.sv
