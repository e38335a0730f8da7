// Open-row deadline progress checker

module ard_sch_open_sva #(
    parameter int RQ_N  = 64,
    parameter int CHK   = RQ_N,
    parameter int LIMIT = 300
) (
    input            clk,
    input            rst_n,
    input [RQ_N-1:0] txq_rq_valid,
    input [RQ_N-1:0] txq_rq_ready,
    input [RQ_N-1:0] txq_rq_hit,
    input [RQ_N-1:0] qos_rq_due,
    input            txq_rd_alloc_valid,
    input [     5:0] txq_rd_alloc_idx,
    input            bnk_col_issue_valid,
    input            bnk_col_issue_wr,
    input [     5:0] bnk_col_issue_idx
);

  // Count from the first cycle a read is due, ready and on an open row until its RD issues. Restart
  // when it stops being due, because a change of its port's class or deadline can take the due flag
  // away while it waits, and on a new allocation, because a forwarded read leaves without an RD and its
  // entry can be refilled with no idle cycle between.
  reg [CHK-1:0] started_q;
  reg [9:0] wait_cnt[0:CHK-1];
  reg late;
  integer e;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started_q <= {CHK{1'b0}};
      for (e = 0; e < CHK; e = e + 1) wait_cnt[e] <= 10'd0;
    end else begin
      for (e = 0; e < CHK; e = e + 1) begin
        if (!txq_rq_valid[e] || !qos_rq_due[e] || (bnk_col_issue_valid && !bnk_col_issue_wr &&
                                                    bnk_col_issue_idx == e) ||
            (txq_rd_alloc_valid && txq_rd_alloc_idx == e)) begin
          started_q[e] <= 1'b0;
          wait_cnt[e]  <= 10'd0;
        end else if (started_q[e] || (txq_rq_ready[e] && txq_rq_hit[e])) begin
          started_q[e] <= 1'b1;
          if (wait_cnt[e] != 10'h3ff) wait_cnt[e] <= wait_cnt[e] + 10'd1;
        end
      end
    end
  end

  reg [5:0] late_idx;
  always @(*) begin
    late = 1'b0;
    late_idx = 6'd0;
    for (e = 0; e < CHK; e = e + 1) begin
      if (wait_cnt[e] > LIMIT) begin
        late = 1'b1;
        late_idx = e[5:0];
      end
    end
  end

  a_due_read_progress :
  assert property (@(posedge clk) disable iff (!rst_n) !late)
  else $error("due read %0d on an open row still waits after %0d cycles", late_idx, LIMIT);

endmodule
