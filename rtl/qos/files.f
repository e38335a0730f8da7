ard_qos_arb.v
ard_qos_bucket.v
ard_qos_ins.v
ard_qos_age.v
ard_qos_due.v
ard_qos_hold.v
ard_qos.v
