ard_ref.v
