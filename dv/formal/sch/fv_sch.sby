[tasks]
bmc aig
cover
rt_bmc rt short deep aig
rt_deep rt short deep aig
rt_ref rt
rt_cover rt short

[options]
bmc: mode bmc
bmc: depth 28
cover: mode cover
cover: depth 24
# A read can first fall due in step 4, and a clocked assertion reports a break one step late. For a read
# that falls due in step 4, depth 28 holds its whole bound with per-bank refresh (21 cycles), and depth
# 35 the longest bound of the short set (28 cycles, all-bank refresh, a blocking write and a second due
# read). A read that falls due later is checked only up to the last step.
rt_bmc: mode bmc
rt_bmc: depth 28
rt_deep: mode bmc
rt_deep: depth 35
rt_ref: mode bmc
rt_ref: depth 16
# A due read that waited for a write first issues its RD in step 15
rt_cover: mode cover
rt_cover: depth 18

[engines]
# Run the open-row and deadline jobs on ABC's bmc3 and the covers on btormc, which settle the deepest
# steps several times faster than the SMT solvers
bmc: abc bmc3
rt_bmc: abc bmc3
rt_deep: abc bmc3
cover: btor btormc
rt_cover: btor btormc
# Skip the assumption check before each step, which took most of the run time. The cover tasks on the
# same harness and the deliberate test bugs of dv/mutants show that the assumptions leave deep traces.
rt_ref: smtbmc --nopresat yices

[script]
~rt: read_slang --top fv_sch -I . ard_bnk_cnt.v ard_bnk_tmr.v ard_bnk_load.v ard_bnk_chk.v ard_bnk_soon.v ard_bnk_bank.v ard_bnk_rank.v ard_bnk.v ard_sch_pick.v ard_sch_any2.v ard_sch_col.v ard_sch_row.v ard_sch.v ard_sch_open_sva.sv ard_sch_due_sva.sv fv_sch.sv
deep: read_slang --top fv_sch -G QN=4 -G DUE_N=2 -G REF_ON=1 -G REF_RULE=0 -G SHORT_SET=1 -G DEP_ON=1 -G BL32_ON=0 -I . ard_bnk_cnt.v ard_bnk_tmr.v ard_bnk_load.v ard_bnk_chk.v ard_bnk_soon.v ard_bnk_bank.v ard_bnk_rank.v ard_bnk.v ard_sch_pick.v ard_sch_any2.v ard_sch_col.v ard_sch_row.v ard_sch.v ard_sch_open_sva.sv ard_sch_due_sva.sv fv_sch.sv
rt_ref: read_slang --top fv_sch -G QN=4 -G DUE_N=2 -G REF_ON=1 -I . ard_bnk_cnt.v ard_bnk_tmr.v ard_bnk_load.v ard_bnk_chk.v ard_bnk_soon.v ard_bnk_bank.v ard_bnk_rank.v ard_bnk.v ard_sch_pick.v ard_sch_any2.v ard_sch_col.v ard_sch_row.v ard_sch.v ard_sch_open_sva.sv ard_sch_due_sva.sv fv_sch.sv
rt_cover: read_slang --top fv_sch -G QN=4 -G DUE_N=2 -G REF_ON=1 -G SHORT_SET=1 -G DEP_ON=1 -G BL32_ON=0 -G LONG_WAIT=6 -I . ard_bnk_cnt.v ard_bnk_tmr.v ard_bnk_load.v ard_bnk_chk.v ard_bnk_soon.v ard_bnk_bank.v ard_bnk_rank.v ard_bnk.v ard_sch_pick.v ard_sch_any2.v ard_sch_col.v ard_sch_row.v ard_sch.v ard_sch_open_sva.sv ard_sch_due_sva.sv fv_sch.sv
prep -top fv_sch
# Flatten, map the indexed part-selects and tie their out-of-range bits to zero, which is how the SMT2
# model reads them. The AIGER writer refuses undefined bits. Every pass keeps don't-care bits, so no
# register loses its free initial value.
aig: flatten
aig: setundef -undriven -anyseq
aig: opt -fast -keepdc
aig: wreduce -keepdc
aig: opt -fast -keepdc
aig: techmap t:$shiftx
aig: setundef -zero
aig: opt -fast -keepdc

[files]
../../../rtl/include/ard_defs.vh
../../../rtl/include/ard_tim_fn.vh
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
