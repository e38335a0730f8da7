// Bank unit checker

module ard_bnk_sva (
    input             clk,
    input             rst_n,
    input             seq_own,
    input             sch_col_valid,
    input             sch_col_wr,
    input [      2:0] col_rg,
    input [      1:0] csr_bank_org,
    input [      5:0] sch_col_idx,
    input [     31:0] txq_wq_lock,
    input [      1:0] bnk_slot_valid,
    input [      7:0] bnk_slot_code,
    input [      1:0] bnk_slot_rank,
    input [      7:0] bnk_slot_bank,
    input [     35:0] bnk_slot_row,
    input             bnk_wr_issue_valid,
    input             bnk_col_issue_valid,
    input             bnk_col_drop_valid,
    input [      1:0] bnk_ev_valid,
    input [     31:0] open_q,
    input [32*18-1:0] open_row_q,
    input [     31:0] act_zero,
    input [     31:0] pre_zero,
    input [     31:0] col_zero,
    input [      7:0] rd_zero,
    input [      7:0] wr_zero,
    input [      1:0] rfc_zero,
    input [      1:0] pwr_zero,
    input [      1:0] pdown_q
);

  localparam bit [3:0] C_ACT = 4'd1, C_RD = 4'd2, C_WR = 4'd3, C_MWR = 4'd4, C_PRE = 4'd5;
  localparam bit [3:0] C_PREA = 4'd6;
  localparam bit [3:0] C_SRE = 4'd11, C_SRX = 4'd12, C_PDE = 4'd13, C_PDX = 4'd14;

  wire [3:0] code0 = bnk_slot_code[3:0];
  wire [3:0] code1 = bnk_slot_code[7:4];
  wire col0 = bnk_slot_valid[0] && (code0 == C_RD || code0 == C_WR || code0 == C_MWR);
  wire col1 = bnk_slot_valid[1] && (code1 == C_RD || code1 == C_WR || code1 == C_MWR);
  wire [4:0] rb0 = {bnk_slot_rank[0], bnk_slot_bank[3:0]};
  wire [4:0] rb1 = {bnk_slot_rank[1], bnk_slot_bank[7:4]};
  wire [1:0] grp0 = (csr_bank_org == 2'd2) ? bnk_slot_bank[1:0] : 2'd0;
  wire [2:0] rg0 = {bnk_slot_rank[0], grp0};

  // Slot use
  a_slot_order :
  assert property (@(posedge clk) disable iff (!rst_n) bnk_slot_valid[1] |-> bnk_slot_valid[0]);
  a_col_slot0 :
  assert property (@(posedge clk) disable iff (!rst_n) !col1);
  a_seq_own :
  assert property (@(posedge clk) disable iff (!rst_n) seq_own |-> bnk_slot_valid == 2'b00);
  a_one_row_per_rank :
  assert property (@(posedge clk) disable iff (!rst_n)
      (bnk_slot_valid == 2'b11 && !col0) |-> bnk_slot_rank[0] != bnk_slot_rank[1]);

  // A rank in a power state gets only its exit, and nothing before its power timer has expired
  genvar s;
  for (s = 0; s < 2; s = s + 1) begin : g_slot_pwr
    wire [3:0] code = bnk_slot_code[s*4+:4];
    wire rank = bnk_slot_rank[s];
    wire is_exit = code == C_SRX || code == C_PDX;
    a_pwr_exit_only :
    assert property (@(posedge clk) disable iff (!rst_n)
        bnk_slot_valid[s] |-> (pdown_q[rank] == is_exit) && pwr_zero[rank]);
    a_sre_closed :
    assert property (@(posedge clk) disable iff (!rst_n)
        (bnk_slot_valid[s] && code == C_SRE) |-> (open_q[rank*16+:16] == 16'd0) &&
        (&act_zero[rank*16+:16]));
  end

  // Column commands go to the open row once its timers have run out
  a_col_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      col0 |-> open_q[rb0] && open_row_q[rb0*18+:18] == bnk_slot_row[17:0] && col_zero[rb0]);
  a_rd_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) (col0 && code0 == C_RD) |-> rd_zero[rg0]);
  a_wr_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) (col0 && code0 != C_RD) |-> wr_zero[rg0]);

  // The scheduler's look-ahead never offers a read inside its column spacing
  a_rd_offer_spaced :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sch_col_valid && !sch_col_wr && !seq_own) |-> rd_zero[col_rg]);

  // No precharge-all while the rank refreshes
  a_prea_rfc :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!(bnk_slot_valid[0] && code0 == C_PREA) || rfc_zero[bnk_slot_rank[0]]) &&
      (!(bnk_slot_valid[1] && code1 == C_PREA) || rfc_zero[bnk_slot_rank[1]]));

  // Row commands respect the bank state and bank timers
  a_act_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
      (bnk_slot_valid[0] && code0 == C_ACT) |-> !open_q[rb0] && act_zero[rb0]);
  a_act_closed1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      (bnk_slot_valid[1] && code1 == C_ACT) |-> !open_q[rb1] && act_zero[rb1]);
  a_pre_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      (bnk_slot_valid[0] && code0 == C_PRE) |-> open_q[rb0] && pre_zero[rb0]);
  a_pre_open1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      (bnk_slot_valid[1] && code1 == C_PRE) |-> open_q[rb1] && pre_zero[rb1] &&
      !(col0 && rb0 == rb1));
  a_act_opens :
  assert property (@(posedge clk) disable iff (!rst_n)
      (bnk_slot_valid[0] && code0 == C_ACT) |=> open_q[$past(
      rb0
  )]);

  // Write issue and column results
  a_wr_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
      bnk_wr_issue_valid |-> col0 && code0 != C_RD && !txq_wq_lock[sch_col_idx[4:0]]);
  a_col_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      (bnk_col_issue_valid || bnk_col_drop_valid) == $past(
      sch_col_valid
  ));
  a_col_result_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(bnk_col_issue_valid && bnk_col_drop_valid));
  a_issue_matches_slot :
  assert property (@(posedge clk) disable iff (!rst_n) col0 |-> sch_col_valid);
  a_events :
  assert property (@(posedge clk) disable iff (!rst_n) bnk_ev_valid == $past(bnk_slot_valid));

endmodule

// Timer counter checker
module ard_bnk_cnt_sva #(
    parameter W = 10
) (
    input         clk,
    input         rst_n,
    input         load,
    input [W-1:0] load_val,
    input [W-1:0] cnt_q
);

  // Count down by one, or take a later limit on a load
  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      load
  ) |-> (cnt_q == (($past(
      cnt_q
  ) == 0) ? 0 : $past(
      cnt_q
  ) - 1'b1)));
  a_load :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      load
  ) |-> (cnt_q >= $past(
      load_val
  )) && (cnt_q >= (($past(
      cnt_q
  ) == 0) ? 0 : $past(
      cnt_q
  ) - 1'b1)));

endmodule

// Timer checker for a counter whose load compare is made outside
module ard_bnk_tmr_sva #(
    parameter W = 10
) (
    input         clk,
    input         rst_n,
    input         load,
    input [W-1:0] load_val,
    input         load_later,
    input [W-1:0] cnt_q,
    input         load_zero,
    input         zero
);

  // The outside compare matches the load against the running count
  a_later :
  assert property (@(posedge clk) disable iff (!rst_n) load |-> load_later == (load_val >= cnt_q));

  // The outside zero flag matches the load
  a_load_zero :
  assert property (@(posedge clk) disable iff (!rst_n) load |-> load_zero == (load_val == {W{1'b0}}));

  // The registered zero flag follows the count
  a_zero :
  assert property (@(posedge clk) disable iff (!rst_n) zero == (cnt_q == {W{1'b0}}));

endmodule

bind ard_bnk ard_bnk_sva u_sva (
    .clk(clk),
    .rst_n(rst_n),
    .seq_own(seq_own),
    .sch_col_valid(sch_col_valid),
    .sch_col_wr(sch_col_wr),
    .col_rg(col_rg),
    .csr_bank_org(csr_bank_org),
    .sch_col_idx(sch_col_idx),
    .txq_wq_lock(txq_wq_lock),
    .bnk_slot_valid(bnk_slot_valid),
    .bnk_slot_code(bnk_slot_code),
    .bnk_slot_rank(bnk_slot_rank),
    .bnk_slot_bank(bnk_slot_bank),
    .bnk_slot_row(bnk_slot_row),
    .bnk_wr_issue_valid(bnk_wr_issue_valid),
    .bnk_col_issue_valid(bnk_col_issue_valid),
    .bnk_col_drop_valid(bnk_col_drop_valid),
    .bnk_ev_valid(bnk_ev_valid),
    .open_q(open_q),
    .open_row_q(open_row_q),
    .act_zero(act_zero),
    .pre_zero(pre_zero),
    .col_zero(col_zero),
    .rd_zero(rd_zero),
    .wr_zero(wr_zero),
    .rfc_zero(rfc_zero),
    .pwr_zero(pwr_zero),
    .pdown_q(pdown_q)
);

bind ard_bnk_tmr ard_bnk_cnt_sva #(
    .W(W)
) u_sva (
    .clk(clk),
    .rst_n(rst_n),
    .load(load),
    .load_val(load_val),
    .cnt_q(cnt_q)
);

bind ard_bnk_tmr ard_bnk_tmr_sva #(
    .W(W)
) u_tmr_sva (
    .clk(clk),
    .rst_n(rst_n),
    .load(load),
    .load_val(load_val),
    .load_later(load_later),
    .cnt_q(cnt_q),
    .load_zero(load_zero),
    .zero(zero)
);

// Bank timer checker: the auto-precharge sum counter follows the precharge counter
module ard_bnk_bank_sva #(
    parameter W = 10
) (
    input         clk,
    input         rst_n,
    input         pre_zero,
    input [W-1:0] pre_cnt,
    input [  W:0] pre_sum_q,
    input [  W:0] ap_ras_sum,
    input [W-1:0] ld_ras
);

  a_pre_sum_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
      !pre_zero |-> pre_sum_q == (W + 1)'({1'b0, pre_cnt} + ap_ras_sum - {1'b0, ld_ras}));

endmodule

bind ard_bnk_bank ard_bnk_bank_sva #(
    .W(CNT_W)
) u_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .pre_zero  (pre_zero),
    .pre_cnt   (pre_cnt),
    .pre_sum_q (pre_sum_q),
    .ap_ras_sum(ap_ras_sum),
    .ld_ras    (ld_ras)
);
