ard_txq_free.v
ard_txq_hit.v
ard_txq_ecc.v
ard_txq_ins.v
ard_txq_dep.v
ard_txq_rq.v
ard_txq_wq.v
ard_txq.v
