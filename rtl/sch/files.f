ard_sch_pick.v
ard_sch_any2.v
ard_sch_col.v
ard_sch_row.v
ard_sch.v
