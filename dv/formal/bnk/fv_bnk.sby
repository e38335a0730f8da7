[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 5
cover: mode cover
cover: depth 18

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang --top fv_bnk -I . ard_bnk_cnt.v ard_bnk_tmr.v ard_bnk_load.v ard_bnk_chk.v ard_bnk_soon.v ard_bnk_bank.v ard_bnk_rank.v ard_bnk.v ard_bnk_timing_sva.sv fv_bnk.sv
prep -top fv_bnk

[files]
../../../rtl/include/ard_defs.vh
../../../rtl/include/ard_tim_fn.vh
../../../rtl/bnk/ard_bnk_cnt.v
../../../rtl/bnk/ard_bnk_tmr.v
../../../rtl/bnk/ard_bnk_load.v
../../../rtl/bnk/ard_bnk_chk.v
../../../rtl/bnk/ard_bnk_soon.v
../../../rtl/bnk/ard_bnk_bank.v
../../../rtl/bnk/ard_bnk_rank.v
../../../rtl/bnk/ard_bnk.v
../../sva/ard_bnk_timing_sva.sv
fv_bnk.sv
