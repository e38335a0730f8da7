// Refresh bound checker

module ard_ref_fv_sva (
    input        clk,
    input        rst_n,
    input        csr_ref_en,
    input [ 1:0] ref_present,
    input        ref_started_q,
    input [ 1:0] ref_req,
    input [ 1:0] ref_urgent,
    input [ 4:0] ref_credit0,
    input [ 4:0] ref_credit1,
    input [ 4:0] ref_limit,
    input [15:0] ref_interval,
    input [ 1:0] ref_done0,
    input [ 1:0] ref_done1
);

  wire signed [5:0] credit0 = {ref_credit0[4], ref_credit0};
  wire signed [5:0] credit1 = {ref_credit1[4], ref_credit1};
  wire signed [5:0] limit = {1'b0, ref_limit};
  wire signed [5:0] owed_max = (ref_limit == 5'd0) ? 6'sd1 : limit;
  wire [1:0] gate = {2{ref_started_q && csr_ref_en}} & ref_present;

  // Stop the bounds once the limit is lowered under traffic
  reg limit_moved;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) limit_moved <= 1'b0;
    else if (ref_started_q && $changed(ref_limit)) limit_moved <= 1'b1;
  end

  // Track whether each urgent request was served within one interval
  reg [15:0] urgent_age[0:1];
  reg [1:0] unserved;
  wire [1:0] refreshed = {ref_done1 != 2'd0, ref_done0 != 2'd0};
  integer rank;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      urgent_age[0] <= 16'd0;
      urgent_age[1] <= 16'd0;
      unserved <= 2'b00;
    end else begin
      for (rank = 0; rank < 2; rank = rank + 1) begin
        if (ref_urgent[rank] && !refreshed[rank]) urgent_age[rank] <= urgent_age[rank] + 16'd1;
        else urgent_age[rank] <= 16'd0;
        if (ref_urgent[rank] && !refreshed[rank] && urgent_age[rank] + 16'd1 >= ref_interval)
          unserved[rank] <= 1'b1;
      end
    end
  end

  // Owed count stays within the limit while urgent requests are served in time
  a_owed_bound0 :
  assert property (@(posedge clk) disable iff (!rst_n || limit_moved || unserved[0])
                   credit0 <= owed_max);
  a_owed_bound1 :
  assert property (@(posedge clk) disable iff (!rst_n || limit_moved || unserved[1])
                   credit1 <= owed_max);

  // Pull-in stays within the limit
  a_pull_in0 :
  assert property (@(posedge clk) disable iff (!rst_n || limit_moved) credit0 >= -limit);
  a_pull_in1 :
  assert property (@(posedge clk) disable iff (!rst_n || limit_moved) credit1 >= -limit);

  // Urgent exactly at the limit
  a_urgent_at_limit0 :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 ref_urgent[0] == ($past(
      gate[0]
  ) && credit0 > 6'sd0 && credit0 >= $signed(
      {1'b0, $past(ref_limit)}
  )));
  a_urgent_at_limit1 :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 ref_urgent[1] == ($past(
      gate[1]
  ) && credit1 > 6'sd0 && credit1 >= $signed(
      {1'b0, $past(ref_limit)}
  )));

  // Request while owed, none past the pull-in limit
  a_req_owed0 :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 $past(
      gate[0]
  ) && credit0 > 6'sd0 |-> ref_req[0]);
  a_req_owed1 :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 $past(
      gate[1]
  ) && credit1 > 6'sd0 |-> ref_req[1]);
  a_req_pull_in0 :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 ref_req[0] |-> credit0 > -$signed(
      {1'b0, $past(ref_limit)}
  ));
  a_req_pull_in1 :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 ref_req[1] |-> credit1 > -$signed(
      {1'b0, $past(ref_limit)}
  ));

endmodule

bind ard_ref ard_ref_fv_sva u_fv_sva (
    .clk(clk),
    .rst_n(rst_n),
    .csr_ref_en(csr_ref_en),
    .ref_present(ref_present),
    .ref_started_q(ref_started_q),
    .ref_req(ref_req),
    .ref_urgent(ref_urgent),
    .ref_credit0(ref_credit_q[0]),
    .ref_credit1(ref_credit_q[1]),
    .ref_limit(ref_limit),
    .ref_interval(ref_interval),
    .ref_done0(ref_done_cnt[0]),
    .ref_done1(ref_done_cnt[1])
);
