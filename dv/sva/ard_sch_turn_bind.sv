// Read and write turn checker, bound into the column picker

bind ard_sch_col ard_sch_turn_sva u_turn_sva (
    .clk(clk),
    .rst_n(rst_n),
    .wr_mode_q(wr_mode_q),
    .sch_aged_off(sch_aged_off),
    .rq_live(rq_live),
    .qos_rq_aged(qos_rq_aged),
    .wq_live(wq_live),
    .qos_wq_aged(qos_wq_aged),
    .wr_avail_any(wr_avail_any),
    .rd_avail_any(rd_avail_any),
    .due_stop(due_stop),
    .dep_serve(dep_serve),
    .wq_at_hi(wq_at_hi),
    .wq_at_lo(wq_at_lo),
    .aged_enter(aged_enter),
    .aged_leave(aged_leave),
    .keep_rd(keep_rd),
    .keep_wr(keep_wr)
);
