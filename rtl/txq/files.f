ard_txq_free.v
ard_txq_ecc.v
ard_txq.v
