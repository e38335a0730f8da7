ard_phy.v
