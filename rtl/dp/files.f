ard_dp.v
ard_dp_wr.v
ard_dp_rd.v
ard_dp_rmw.v
