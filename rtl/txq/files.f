ard_txq_free.v
ard_txq.v
