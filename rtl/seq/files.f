ard_seq.v
