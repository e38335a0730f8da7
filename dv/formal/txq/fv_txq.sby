[tasks]
prove
cover

[options]
# The induction closes at length 2 with the helpers of fv_txq.sv. The base case runs to depth 10, so
# that a fault in the queue ends with a trace rather than a failed induction step.
prove: mode prove
prove: depth 10
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang --top fv_txq -I . ard_txq_free.v ard_txq_hit.v ard_txq_ecc.v ard_txq_ins.v ard_txq_dep.v \
  ard_txq_rq.v ard_txq_wq.v ard_txq.v ard_txq_order_sva.sv fv_txq.sv
# Flatten, so that the inputs the harness ties off reach into every module before the model is cut
prep -flatten -top fv_txq

[files]
../../../rtl/include/ard_defs.vh
../../../rtl/txq/ard_txq_free.v
../../../rtl/txq/ard_txq_hit.v
../../../rtl/txq/ard_txq_ecc.v
../../../rtl/txq/ard_txq_ins.v
../../../rtl/txq/ard_txq_dep.v
../../../rtl/txq/ard_txq_rq.v
../../../rtl/txq/ard_txq_wq.v
../../../rtl/txq/ard_txq.v
../../sva/ard_txq_order_sva.sv
fv_txq.sv
