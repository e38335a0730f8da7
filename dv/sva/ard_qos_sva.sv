// QoS and insert arbiter checker

module ard_qos_sva (
    input         clk,
    input         rst_n,
    input         seq_running,
    input         csr_ecc_en,
    input         ecc_ird_valid,
    input         ecc_ird_rsv,
    input [  8:0] ecc_ird_tag,
    input         ecc_iwr_valid,
    input         ecc_iwr_rsv,
    input [  1:0] ecc_iwr_src,
    input         qos_ird_ready,
    input         qos_iwr_ready,
    input [  1:0] qos_rd_ins_kind,
    input [  1:0] qos_wr_ins_src,
    input [  7:0] axi_rd_valid,
    input [  7:0] axi_wr_valid,
    input [ 15:0] csr_qos_class,
    input         txq_rd_ins_ready,
    input         txq_wr_ins_ready,
    input [  1:0] txq_rd_rel_cnt,
    input [  1:0] txq_wr_rel_cnt,
    input [  7:0] qos_rd_ready,
    input [  7:0] qos_wr_ready,
    input         qos_rd_ins_valid,
    input [  2:0] qos_rd_ins_port,
    input [ 67:0] rd_ins_data,
    input         qos_wr_ins_valid,
    input [  2:0] qos_wr_ins_port,
    input [132:0] wr_ins_data,
    input [  6:0] rq_free_q,
    input [  5:0] wq_free_q,
    input [  6:0] rq_fill_held_q,
    input [  6:0] rq_rt_held_q,
    input [  4:0] rq_over_q,
    input [  1:0] rq_free_flag_q,
    input         rq_rt_full_q,
    input         rmw_wait_q,
    input         rmw_grant,
    input         rd_park,
    input         wr_park,
    input         rd_ins_urgent,
    input         wr_ins_urgent,
    input         wr_held_q,
    input [  7:0] hold_valid_q,
    input [  7:0] wr_grant,
    input         ihold_busy,
    input         ihold_grant
);

  function automatic logic [2:0] onehot_index(input logic [7:0] v);
    for (int i = 0; i < 8; i++) if (v[i]) return 3'(i);
    return 3'd0;
  endfunction

  wire [2:0] rd_idx = onehot_index(qos_rd_ready);
  wire rd_rt = csr_qos_class[rd_idx*2+:2] == 2'd2;

  // Shortfalls of the fill and real-time reserves
  wire [6:0] fill_short = (rq_fill_held_q < 7'd16) ? 7'd16 - rq_fill_held_q : 7'd0;
  wire [6:0] rt_short = (rq_rt_held_q < 7'd4) ? 7'd4 - rq_rt_held_q : 7'd0;
  wire [6:0] keep_rt = fill_short;
  wire [6:0] keep_shared = fill_short + rt_short;

  // The registered free-entry flags match the count against the reserves of this cycle
  wire [6:0] keep_fill = (fill_short == 7'd0) ? rt_short : 7'd0;
  a_free_flags :
  assert property (@(posedge clk) disable iff (!rst_n) rq_free_flag_q == {rq_free_q > 7'd1, rq_free_q != 7'd0});
  a_over_flags :
  assert property (@(posedge clk) disable iff (!rst_n) rq_over_q == {
      rq_free_q > rt_short,
      rq_free_q > keep_shared + 7'd1,
      rq_free_q > keep_shared,
      rq_free_q > keep_rt,
      rq_free_q > keep_fill
  });
  a_rt_full_flag :
  assert property (@(posedge clk) disable iff (!rst_n) rq_rt_full_q == (rt_short == 7'd0));

  // Arm the reserve invariant once the queue is empty with ECC on
  logic rsv_armed;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rsv_armed <= 1'b0;
    else if (!csr_ecc_en) rsv_armed <= 1'b0;
    else if (rq_free_q == 7'd64) rsv_armed <= 1'b1;
  end

  // Grants
  a_rd_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(qos_rd_ready));
  a_wr_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(qos_wr_ready));
  a_rd_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (qos_rd_ready & ~axi_rd_valid) == 8'd0);
  a_wr_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (qos_wr_ready & ~axi_wr_valid) == 8'd0);
  a_rd_running :
  assert property (@(posedge clk) disable iff (!rst_n) !seq_running |-> qos_rd_ready == 8'd0);
  a_wr_running :
  assert property (@(posedge clk) disable iff (!rst_n) !seq_running |-> qos_wr_ready == 8'd0);

  // Insert registers
  a_rd_load :
  assert property (@(posedge clk) disable iff (!rst_n)
    qos_rd_ready != 8'd0 |=> qos_rd_ins_valid && qos_rd_ins_port == $past(
      rd_idx
  ));
  a_wr_load :
  assert property (@(posedge clk) disable iff (!rst_n)
    qos_wr_ready != 8'd0 |=> qos_wr_ins_valid && qos_wr_ins_port == $past(
      onehot_index(qos_wr_ready)
  ));
  a_rd_stall :
  assert property (@(posedge clk) disable iff (!rst_n)
    qos_rd_ins_valid && !txq_rd_ins_ready |-> qos_rd_ready == 8'd0);
  a_wr_stall :
  assert property (@(posedge clk) disable iff (!rst_n)
    qos_wr_ins_valid && !txq_wr_ins_ready && !wr_held_q |-> qos_wr_ready == 8'd0);
  a_rd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    qos_rd_ins_valid && !txq_rd_ins_ready && !qos_ird_ready |=> qos_rd_ins_valid && $stable(
      qos_rd_ins_port
  ) && $stable(
      rd_ins_data
  ));
  a_wr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    qos_wr_ins_valid && !txq_wr_ins_ready && !qos_iwr_ready && !wr_held_q |=> qos_wr_ins_valid && $stable(
      qos_wr_ins_port
  ) && $stable(
      wr_ins_data
  ));

  // Only a fill or write-back passes a held request, which waits parked and returns first
  a_rd_pass_rsv :
  assert property (@(posedge clk) disable iff (!rst_n)
    qos_rd_ins_valid && !txq_rd_ins_ready && qos_ird_ready |-> ecc_ird_rsv && !rd_park && !rd_ins_urgent);
  a_wr_pass_rsv :
  assert property (@(posedge clk) disable iff (!rst_n)
    qos_wr_ins_valid && !txq_wr_ins_ready && !wr_held_q && qos_iwr_ready |-> ecc_iwr_rsv && !wr_park && !wr_ins_urgent);
  a_rd_park :
  assert property (@(posedge clk) disable iff (!rst_n)
    qos_rd_ins_valid && !txq_rd_ins_ready && qos_ird_ready |=> rd_park);
  a_wr_park :
  assert property (@(posedge clk) disable iff (!rst_n)
    qos_wr_ins_valid && !txq_wr_ins_ready && !wr_held_q && qos_iwr_ready |=> wr_park);
  a_rd_park_first :
  assert property (@(posedge clk) disable iff (!rst_n) rd_park |-> qos_rd_ready == 8'd0);
  a_wr_park_first :
  assert property (@(posedge clk) disable iff (!rst_n) wr_park |-> qos_wr_ready == 8'd0);
  a_rd_park_return :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_park && (!qos_rd_ins_valid || txq_rd_ins_ready) && !qos_ird_ready |=> qos_rd_ins_valid && !rd_park);
  a_wr_park_return :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_park && (!qos_wr_ins_valid || txq_wr_ins_ready) && !qos_iwr_ready |=> qos_wr_ins_valid && !wr_park);

  // Per-port write hold
  // A write held for its line moves to its port's hold, which returns it before any new write of
  // that port and never pops the port for it.
  a_hold_move :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_held_q && !txq_wr_ins_ready && qos_wr_ins_src == 2'd0 |=> hold_valid_q[$past(qos_wr_ins_port)]);
  a_hold_src :
  assert property (@(posedge clk) disable iff (!rst_n) wr_held_q |-> qos_wr_ins_valid && qos_wr_ins_src != 2'd1);
  a_hold_no_pop :
  assert property (@(posedge clk) disable iff (!rst_n) (qos_wr_ready & hold_valid_q) == 8'd0);
  a_hold_moving_port :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_held_q && qos_wr_ins_src == 2'd0 |-> !qos_wr_ready[qos_wr_ins_port]);
  a_hold_return :
  assert property (@(posedge clk) disable iff (!rst_n)
    (wr_grant & hold_valid_q) != 8'd0 |=> qos_wr_ins_valid && qos_wr_ins_port == $past(onehot_index(wr_grant)));

  // Queue credits
  a_rq_free_range :
  assert property (@(posedge clk) disable iff (!rst_n) rq_free_q <= 7'd64);
  a_wq_free_range :
  assert property (@(posedge clk) disable iff (!rst_n) wq_free_q <= 6'd32);
  a_rq_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) 7'(txq_rd_rel_cnt) <= 7'd64 - rq_free_q);
  a_wq_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) 6'(txq_wr_rel_cnt) <= 6'd32 - wq_free_q);
  // Real-time reads beyond their reserve leave what the other reads leave
  a_rd_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
    !csr_ecc_en && qos_rd_ready != 8'd0 |-> rq_free_q > (rd_rt ? 7'd0 : rt_short));
  a_wr_credit :
  assert property (@(posedge clk) disable iff (!rst_n) qos_wr_ready != 8'd0 |-> wq_free_q != 6'd0);

  // Internal requests go first and keep their own reserve
  a_ird_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    ecc_ird_valid && (!csr_ecc_en || ecc_ird_rsv || rq_free_q > keep_shared) |-> qos_rd_ready == 8'd0);
  a_ird_pass_rt :
  assert property (@(posedge clk) disable iff (!rst_n) ecc_ird_valid && qos_rd_ready != 8'd0 |-> rd_rt);
  a_iwr_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    ecc_iwr_valid && (ecc_iwr_rsv || !ihold_busy) |-> qos_wr_ready == 8'd0);
  a_ihold_first :
  assert property (@(posedge clk) disable iff (!rst_n) ihold_grant |-> wr_grant == 8'd0 && !qos_iwr_ready);
  a_ird_valid :
  assert property (@(posedge clk) disable iff (!rst_n) qos_ird_ready |-> ecc_ird_valid);
  // Only an ECC write-back is urgent, so it is the one internal write never moved to the internal hold
  a_iwr_rsv_src :
  assert property (@(posedge clk) disable iff (!rst_n) ecc_iwr_valid |-> ecc_iwr_rsv == (ecc_iwr_src == 2'd1));
  a_iwr_valid :
  assert property (@(posedge clk) disable iff (!rst_n) qos_iwr_ready |-> ecc_iwr_valid);
  // With ECC on a scrub read leaves what both reserves lack, which can be nothing
  a_ird_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
    qos_ird_ready |-> rq_free_q > (ecc_ird_rsv ? 7'd0 : (csr_ecc_en ? keep_shared : 7'd1)));
  a_iwr_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
    qos_iwr_ready |-> wq_free_q > (ecc_iwr_rsv ? 6'd0 : 6'd1));
  // An internal read counts toward the internal reserve, so it never carries the port kind
  a_ird_kind :
  assert property (@(posedge clk) disable iff (!rst_n) qos_ird_ready |-> ecc_ird_tag[8:7] != 2'd0);
  a_ird_load :
  assert property (@(posedge clk) disable iff (!rst_n)
    qos_ird_ready |=> qos_rd_ins_valid && qos_rd_ins_port == 3'd0);
  a_port_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
    qos_rd_ready != 8'd0 |=> qos_rd_ins_kind == 2'd0);
  a_port_src :
  assert property (@(posedge clk) disable iff (!rst_n)
    qos_wr_ready != 8'd0 |=> qos_wr_ins_src == 2'd0);
  a_ecc_rt_rsv :
  assert property (@(posedge clk) disable iff (!rst_n)
    csr_ecc_en && qos_rd_ready != 8'd0 && rd_rt |-> rq_free_q > keep_rt);
  a_ecc_port_rsv :
  assert property (@(posedge clk) disable iff (!rst_n)
    csr_ecc_en && qos_rd_ready != 8'd0 && (!rd_rt || rt_short == 7'd0) |->
      rq_free_q > keep_shared + 7'(rmw_wait_q));
  a_ecc_int_rsv :
  assert property (@(posedge clk) disable iff (!rst_n)
    csr_ecc_en && qos_ird_ready && !ecc_ird_rsv |-> rq_free_q > keep_shared);
  a_ecc_fill_rsv :
  assert property (@(posedge clk) disable iff (!rst_n)
    csr_ecc_en && qos_ird_ready && ecc_ird_rsv |-> rq_free_q > (fill_short == 7'd0 ? rt_short : 7'd0));
  // Every ECC fill and every real-time read below four held finds an entry
  a_ecc_rsv_kept :
  assert property (@(posedge clk) disable iff (!rst_n) rsv_armed |-> rq_free_q >= keep_shared);
  a_ecc_fill_max :
  assert property (@(posedge clk) disable iff (!rst_n) csr_ecc_en |-> rq_fill_held_q <= 7'd16);
  a_ecc_rmw_rsv :
  assert property (@(posedge clk) disable iff (!rst_n) rmw_grant |-> csr_ecc_en && rq_free_q > keep_shared + 7'd1);

  // Held entries are a part of the taken ones, so a missed release shows as an overflow here
  a_held_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    8'(rq_fill_held_q) + 8'(rq_rt_held_q) + 8'(rq_free_q) <= 8'd64);
  a_held_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    rq_free_q == 7'd64 |-> rq_fill_held_q == 7'd0 && rq_rt_held_q == 7'd0);
  a_ecc_port_wr_rsv :
  assert property (@(posedge clk) disable iff (!rst_n)
    csr_ecc_en && qos_wr_ready != 8'd0 |-> wq_free_q > 6'd2);

endmodule

bind ard_qos ard_qos_sva u_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .seq_running     (seq_running),
    .csr_ecc_en      (csr_ecc_en),
    .ecc_ird_valid   (ecc_ird_valid),
    .ecc_ird_rsv     (ecc_ird_rsv),
    .ecc_ird_tag     (ecc_ird_tag),
    .ecc_iwr_valid   (ecc_iwr_valid),
    .ecc_iwr_rsv     (ecc_iwr_rsv),
    .ecc_iwr_src     (ecc_iwr_src),
    .qos_ird_ready   (qos_ird_ready),
    .qos_iwr_ready   (qos_iwr_ready),
    .qos_rd_ins_kind (qos_rd_ins_kind),
    .qos_wr_ins_src  (qos_wr_ins_src),
    .axi_rd_valid    (axi_rd_valid),
    .axi_wr_valid    (axi_wr_valid),
    .csr_qos_class   (csr_qos_class),
    .txq_rd_ins_ready(txq_rd_ins_ready),
    .txq_wr_ins_ready(txq_wr_ins_ready),
    .txq_rd_rel_cnt  (txq_rd_rel_cnt),
    .txq_wr_rel_cnt  (txq_wr_rel_cnt),
    .qos_rd_ready    (qos_rd_ready),
    .qos_wr_ready    (qos_wr_ready),
    .qos_rd_ins_valid(qos_rd_ins_valid),
    .qos_rd_ins_port (qos_rd_ins_port),
    .rd_ins_data     (rd_ins_data),
    .qos_wr_ins_valid(qos_wr_ins_valid),
    .qos_wr_ins_port (qos_wr_ins_port),
    .wr_ins_data     (wr_ins_data),
    .rq_free_q       (rq_free_q),
    .wq_free_q       (wq_free_q),
    .rq_fill_held_q  (rq_fill_held_q),
    .rq_rt_held_q    (rq_rt_held_q),
    .rq_over_q       (rq_over_q),
    .rq_free_flag_q  (rq_free_flag_q),
    .rq_rt_full_q    (rq_rt_full_q),
    .rmw_wait_q      (rmw_wait_q),
    .rmw_grant       (rmw_grant),
    .rd_park         (rd_park),
    .wr_park         (wr_park),
    .rd_ins_urgent   (rd_ins_urgent),
    .wr_ins_urgent   (wr_ins_urgent),
    .wr_held_q       (wr_held_q),
    .hold_valid_q    (hold_valid_q),
    .wr_grant        (wr_grant),
    .ihold_busy      (ihold_busy),
    .ihold_grant     (ihold_grant)
);

// Write hold checker
module ard_qos_hold_sva (
    input          clk,
    input          rst_n,
    input          txq_wr_ins_ready,
    input          qos_wr_ins_valid,
    input  [  2:0] qos_wr_ins_port,
    input  [  1:0] qos_wr_ins_src,
    input  [ 27:0] qos_wr_ins_laddr,
    input          ins_returned,
    input          wr_held_q,
    input  [  7:0] hold_valid_q,
    input  [1063:0] hold_data_q,
    input  [ 71:0] hold_older_q,
    input          ihold_valid_q,
    input  [132:0] ihold_data_q,
    input          ihold_grant,
    input          qos_wr_ins_line_held
);

  // Held writes of one line
  // The checker numbers each hold in the order of first holds, keeping the number of a write that
  // returns and is held again. A port write taken at the insert must be no later than any held
  // write of its line, which bounds the port writes that pass a held write on its line at zero.
  localparam int OVERTAKE_BOUND = 0;
  wire wr_take = qos_wr_ins_valid && txq_wr_ins_ready;
  wire wr_move = wr_held_q && !txq_wr_ins_ready;
  wire [8:0] all_valid = {ihold_valid_q, hold_valid_q};
  int unsigned hold_order[9];
  int unsigned next_order;
  int unsigned overtaken[9];
  logic [8:0] overtake_now;

  function automatic logic [27:0] hold_line(input int k);
    return (k == 8) ? ihold_data_q[127:100] : hold_data_q[k*133+100+:28];
  endfunction

  always_comb begin
    int unsigned own;
    own = ins_returned ? hold_order[(qos_wr_ins_src == 2'd0) ? int'(qos_wr_ins_port) : 8] : next_order;
    overtake_now = '0;
    for (int k = 0; k < 9; k++) begin
      overtake_now[k] = wr_take && qos_wr_ins_src == 2'd0 && all_valid[k] && hold_line(k) == qos_wr_ins_laddr &&
          hold_order[k] < own;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_order <= 0;
      for (int k = 0; k < 9; k++) begin
        hold_order[k] <= 0;
        overtaken[k] <= 0;
      end
    end else begin
      for (int k = 0; k < 9; k++) if (overtake_now[k]) overtaken[k] <= overtaken[k] + 1;
      if (wr_move && !ins_returned) begin
        next_order <= next_order + 1;
        hold_order[(qos_wr_ins_src == 2'd0) ? int'(qos_wr_ins_port) : 8] <= next_order;
        overtaken[(qos_wr_ins_src == 2'd0) ? int'(qos_wr_ins_port) : 8] <= 0;
      end
    end
  end

  a_line_overtake :
  assert property (@(posedge clk) disable iff (!rst_n) overtake_now == 9'd0);
  generate
    for (genvar k = 0; k < 9; k++) begin : g_overtake
      a_line_overtake_bound :
      assert property (@(posedge clk) disable iff (!rst_n) overtaken[k] <= OVERTAKE_BOUND);
    end
  endgenerate
  // A held port write at the insert is reported to the queue, which must not take it
  a_hold_move_int :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_move && qos_wr_ins_src != 2'd0 |=> ihold_valid_q);
  a_line_held_kept :
  assert property (@(posedge clk) disable iff (!rst_n) qos_wr_ins_line_held |-> !txq_wr_ins_ready);
  // No two valid holds name each other as older
  generate
    for (genvar j = 0; j < 8; j++) begin : g_age_row
      for (genvar k = 0; k < 8; k++) begin : g_age_col
        if (j < k) begin : g_pair
          a_hold_age_order :
          assert property (@(posedge clk) disable iff (!rst_n)
            hold_valid_q[j] && hold_valid_q[k] |-> !(hold_older_q[j*9+k] && hold_older_q[k*9+j]));
        end
      end
    end
  endgenerate

  c_line_held :
  cover property (@(posedge clk) disable iff (!rst_n) qos_wr_ins_line_held && wr_move);
  c_ihold_return :
  cover property (@(posedge clk) disable iff (!rst_n) ihold_grant);

endmodule

bind ard_qos_hold ard_qos_hold_sva u_sva (
    .clk                 (clk),
    .rst_n               (rst_n),
    .txq_wr_ins_ready    (txq_wr_ins_ready),
    .qos_wr_ins_valid    (qos_wr_ins_valid),
    .qos_wr_ins_port     (qos_wr_ins_port),
    .qos_wr_ins_src      (qos_wr_ins_src),
    .qos_wr_ins_laddr    (qos_wr_ins_laddr),
    .ins_returned        (ins_returned),
    .wr_held_q           (wr_held_q),
    .hold_valid_q        (hold_valid_q),
    .hold_data_q         (hold_data_q),
    .hold_older_q        (hold_older_q),
    .ihold_valid_q       (ihold_valid_q),
    .ihold_data_q        (ihold_data_q),
    .ihold_grant         (ihold_grant),
    .qos_wr_ins_line_held(qos_wr_ins_line_held)
);

// Token-bucket checker
module ard_qos_bucket_sva (
    input               clk,
    input               rst_n,
    input        [15:0] csr_rate,
    input        [ 1:0] bucket_charge,
    input               bucket_ok,
    input signed [17:0] level_q
);

  // The level never goes below zero, and a charge is taken only while the port is offered
  a_level_floor :
  assert property (@(posedge clk) disable iff (!rst_n) level_q >= 18'sd0);

  a_charge_offered :
  assert property (@(posedge clk) disable iff (!rst_n)
    (bucket_charge != 2'd0) && (csr_rate != 16'd0) |-> bucket_ok);

endmodule

bind ard_qos_bucket ard_qos_bucket_sva u_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .csr_rate     (csr_rate),
    .bucket_charge(bucket_charge),
    .bucket_ok    (bucket_ok),
    .level_q      (level_q)
);

// Entry age checker
module ard_qos_age_sva (
    input        clk,
    input        rst_n,
    input        txq_rd_alloc_valid,
    input [ 5:0] txq_rd_alloc_idx,
    input [ 2:0] txq_rd_alloc_port,
    input        txq_wr_alloc_valid,
    input [ 4:0] txq_wr_alloc_idx,
    input [15:0] csr_qos_class,
    input [95:0] csr_qos_deadline,
    input [11:0] csr_age_limit,
    input [63:0] rq_due_port,
    input [63:0] qos_rq_aged,
    input [31:0] wq_age_aged
);

  // Count each entry's age from 0 in its allocation cycle, the first cycle in which it is valid, and
  // keep its port. The flags are formed from the settings of the cycle before, so those are compared.
  localparam int AGE_TOP = 65535;
  int unsigned rq_age_q[64];
  int unsigned wq_age_q[32];
  logic [2:0] rq_port_q[64];
  logic [15:0] class_q;
  logic [95:0] deadline_q;
  logic [11:0] limit_q;
  logic [63:0] due_early;
  logic [63:0] rd_aged_early;
  logic [31:0] wr_aged_early;

  function automatic bit rd_fresh(input int e);
    return txq_rd_alloc_valid && int'(txq_rd_alloc_idx) == e;
  endfunction

  function automatic bit wr_fresh(input int e);
    return txq_wr_alloc_valid && int'(txq_wr_alloc_idx) == e;
  endfunction

  always_comb begin
    for (int e = 0; e < 64; e++) begin
      int unsigned age;
      logic [2:0] port;
      age = rd_fresh(e) ? 0 : rq_age_q[e];
      port = rd_fresh(e) ? txq_rd_alloc_port : rq_port_q[e];
      due_early[e] = rq_due_port[e] && (class_q[port*2+:2] != 2'd2 || age < int'(deadline_q[port*12+:12]));
      rd_aged_early[e] = qos_rq_aged[e] && age < int'(limit_q);
    end
    for (int e = 0; e < 32; e++) begin
      wr_aged_early[e] = wq_age_aged[e] && (wr_fresh(e) ? 0 : wq_age_q[e]) < int'(limit_q);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int e = 0; e < 64; e++) begin
        rq_age_q[e]  <= 0;
        rq_port_q[e] <= 3'd0;
      end
      for (int e = 0; e < 32; e++) wq_age_q[e] <= 0;
      class_q    <= '0;
      deadline_q <= '0;
      limit_q    <= '0;
    end else begin
      for (int e = 0; e < 64; e++) begin
        if (rd_fresh(e)) begin
          rq_age_q[e]  <= 1;
          rq_port_q[e] <= txq_rd_alloc_port;
        end else if (rq_age_q[e] < AGE_TOP) begin
          rq_age_q[e] <= rq_age_q[e] + 1;
        end
      end
      for (int e = 0; e < 32; e++) begin
        if (wr_fresh(e)) wq_age_q[e] <= 1;
        else if (wq_age_q[e] < AGE_TOP) wq_age_q[e] <= wq_age_q[e] + 1;
      end
      class_q    <= csr_qos_class;
      deadline_q <= csr_qos_deadline;
      limit_q    <= csr_age_limit;
    end
  end

  // No read is due before its age reaches its real-time port's deadline, and no entry is aged before
  // its age reaches the age limit, the allocation cycle included
  a_due_after_deadline :
  assert property (@(posedge clk) disable iff (!rst_n) due_early == 64'd0)
  else $error("ard_qos: read entries %h due before their deadline", $sampled(due_early));
  a_rd_aged_after_limit :
  assert property (@(posedge clk) disable iff (!rst_n) rd_aged_early == 64'd0)
  else $error("ard_qos: read entries %h aged before the age limit", $sampled(rd_aged_early));
  a_wr_aged_after_limit :
  assert property (@(posedge clk) disable iff (!rst_n) wr_aged_early == 32'd0)
  else $error("ard_qos: write entries %h aged before the age limit", $sampled(wr_aged_early));

endmodule

bind ard_qos ard_qos_age_sva u_age_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .txq_rd_alloc_valid(txq_rd_alloc_valid),
    .txq_rd_alloc_idx  (txq_rd_alloc_idx),
    .txq_rd_alloc_port (txq_rd_alloc_port),
    .txq_wr_alloc_valid(txq_wr_alloc_valid),
    .txq_wr_alloc_idx  (txq_wr_alloc_idx),
    .csr_qos_class     (csr_qos_class),
    .csr_qos_deadline  (csr_qos_deadline),
    .csr_age_limit     (csr_age_limit),
    .rq_due_port       (rq_due_port),
    .qos_rq_aged       (qos_rq_aged),
    .wq_age_aged       (wq_age_aged)
);
