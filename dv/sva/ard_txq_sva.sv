// Transaction queue checker

module ard_txq_sva (
    input        clk,
    input        rst_n,
    input        qos_rd_ins_valid,
    input [ 2:0] qos_rd_ins_port,
    input [27:0] qos_rd_ins_laddr,
    input [ 6:0] qos_rd_ins_rbl,
    input        qos_wr_ins_valid,
    input [ 2:0] qos_wr_ins_port,
    input [27:0] qos_wr_ins_laddr,
    input [ 6:0] qos_wr_ins_wbl,
    input [63:0] qos_wr_ins_mask,
    input        txq_rd_ins_ready,
    input        txq_wr_ins_ready,
    input        bnk_col_issue_valid,
    input        bnk_col_issue_wr,
    input [ 5:0] bnk_col_issue_idx,
    input        axi_merge_done,
    input        axi_fwd_done,
    input        txq_rd_alloc_valid,
    input [ 5:0] txq_rd_alloc_idx,
    input        txq_wr_alloc_valid,
    input [ 4:0] txq_wr_alloc_idx,
    input [ 1:0] txq_rd_rel_cnt,
    input [ 1:0] txq_wr_rel_cnt,
    input [ 7:0] txq_wr_vis,
    input        txq_fwd_valid,
    input        txq_mrg_valid,
    input        txq_free_valid,
    input        txq_rq_empty,
    input        txq_wq_empty,
    input [63:0] txq_rq_valid,
    input [63:0] txq_rq_ready,
    input [31:0] txq_wq_valid,
    input [31:0] txq_wq_ready,
    input [31:0] txq_wq_lock,
    input        txq_rd_dep_wr,
    input [31:0] txq_wq_blocks_rd,
    input [ 1:0] qos_rd_ins_kind,
    input [ 1:0] qos_wr_ins_src,
    input        qos_wr_ins_rmw,
    input        rmw_block,
    input        wr_line_waits,
    input        qos_wr_ins_line_held,
    input [31:0] wq_rmw_q,
    input [255:0] txq_wq_poison,
    input [63:0] rq_dep_valid_q,
    input [31:0] wq_young_q,
    input [31:0] wq_pred_valid_q,
    input        fwd_active_q,
    input [ 4:0] fwd_idx_q,
    input        mrg_active_q,
    input [ 4:0] mrg_idx_q,
    input [ 5:0] rq_next_idx_q,
    input        rq_next_valid_q,
    input [ 4:0] wq_next_idx_q,
    input        wq_next_valid_q
);

  reg fwd_open_q;
  reg mrg_open_q;
  logic [31:0] wq_poison_any;

  always_comb for (int w = 0; w < 32; w++) wq_poison_any[w] = |txq_wq_poison[w*8+:8];

  // Count copies in flight from the outside view
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_open_q <= 1'b0;
      mrg_open_q <= 1'b0;
    end else begin
      if (txq_fwd_valid) fwd_open_q <= 1'b1;
      else if (axi_fwd_done) fwd_open_q <= 1'b0;
      if (txq_mrg_valid) mrg_open_q <= 1'b1;
      else if (axi_merge_done) mrg_open_q <= 1'b0;
    end
  end

  // Insert handshakes
  // A held request stays until taken, unless an ECC fill or write-back passes it. A write that was
  // held for its line, or behind an earlier held write of its line, in the cycle before may also leave
  // for its port's hold in the insert arbiter.
  a_rd_ins_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    qos_rd_ins_valid && !txq_rd_ins_ready |=> qos_rd_ins_valid && (($stable(qos_rd_ins_laddr)
      && $stable(qos_rd_ins_port) && $stable(qos_rd_ins_rbl)) ||
      (qos_rd_ins_kind == 2'd2 && $past(qos_rd_ins_kind) != 2'd2)));
  a_wr_ins_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    qos_wr_ins_valid && !txq_wr_ins_ready && !$past(qos_wr_ins_valid && (wr_line_waits || qos_wr_ins_line_held)) |=>
      qos_wr_ins_valid && (($stable(qos_wr_ins_laddr)
      && $stable(qos_wr_ins_port) && $stable(qos_wr_ins_wbl) && $stable(qos_wr_ins_mask)) ||
      (qos_wr_ins_src == 2'd1 && $past(qos_wr_ins_src) != 2'd1)));

  // Free pointers never name a valid entry
  a_rq_free_not_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    rq_next_valid_q |-> !txq_rq_valid[rq_next_idx_q]);
  a_wq_free_not_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    wq_next_valid_q |-> !txq_wq_valid[wq_next_idx_q]);

  // Allocations land in valid entries
  a_rd_alloc_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    txq_rd_alloc_valid |-> txq_rq_valid[txq_rd_alloc_idx]);
  a_wr_alloc_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    txq_wr_alloc_valid |-> txq_wq_valid[txq_wr_alloc_idx]);

  // Only ready entries issue
  a_rd_issue_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    bnk_col_issue_valid && !bnk_col_issue_wr |-> txq_rq_ready[bnk_col_issue_idx]);
  a_wr_issue_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    bnk_col_issue_valid && bnk_col_issue_wr |->
      txq_wq_ready[bnk_col_issue_idx[4:0]] && !txq_wq_lock[bnk_col_issue_idx[4:0]]);

  // Flags stay inside valid entries
  a_rq_ready_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (txq_rq_ready & ~txq_rq_valid) == 64'd0);
  a_wq_ready_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (txq_wq_ready & ~txq_wq_valid) == 32'd0);
  a_wq_flags_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((txq_wq_lock | txq_wq_blocks_rd | wq_young_q | wq_pred_valid_q) & ~txq_wq_valid) == 32'd0);
  a_ready_not_locked :
  assert property (@(posedge clk) disable iff (!rst_n) (txq_wq_ready & txq_wq_lock) == 32'd0);
  a_rd_ready_no_dep :
  assert property (@(posedge clk) disable iff (!rst_n)
    (txq_rq_ready & rq_dep_valid_q) == 64'd0);
  a_wr_ready_no_pred :
  assert property (@(posedge clk) disable iff (!rst_n)
    (txq_wq_ready & wq_pred_valid_q) == 32'd0);
  a_dep_summary :
  assert property (@(posedge clk) disable iff (!rst_n)
    txq_rd_dep_wr == |(txq_rq_valid & rq_dep_valid_q));
  a_empty_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
    (txq_rq_empty -> txq_rq_valid == 64'd0) && (txq_wq_empty -> txq_wq_valid == 32'd0));

  // Locks only while a copy slot holds the entry
  a_lock_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    $countones(txq_wq_lock & ~wq_rmw_q) <= (32'(fwd_active_q) + 32'(mrg_active_q)));
  a_rmw_locked :
  assert property (@(posedge clk) disable iff (!rst_n) (wq_rmw_q & ~txq_wq_lock) == 32'd0);

  // RMW fills and poison
  // A waiting ECC fill goes ahead of a sub-word write, which then waits
  a_rmw_no_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    qos_wr_ins_valid && qos_wr_ins_rmw && txq_wr_ins_ready |-> !txq_rd_ins_ready);
  a_rmw_after_fill :
  assert property (@(posedge clk) disable iff (!rst_n)
    qos_wr_ins_valid && qos_wr_ins_rmw && qos_rd_ins_valid && qos_rd_ins_kind == 2'd2 |-> !txq_wr_ins_ready);
  // Fill pointer moves only with its write
  a_rmw_fill_ptr :
  assert property (@(posedge clk) disable iff (!rst_n) rmw_block |-> rq_next_valid_q && txq_wr_ins_ready);
  // A write waiting for its line lets reads pass
  a_rmw_wait_passes_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    qos_wr_ins_valid && qos_wr_ins_rmw && wr_line_waits && qos_rd_ins_valid && rq_next_valid_q &&
      !fwd_active_q |-> txq_rd_ins_ready);
  a_rmw_fill_alloc :
  assert property (@(posedge clk) disable iff (!rst_n)
    qos_wr_ins_valid && qos_wr_ins_rmw && txq_wr_ins_ready |=>
      txq_rd_alloc_valid && txq_wr_alloc_valid && !txq_mrg_valid && !txq_free_valid);
  a_poison_after_rmw :
  assert property (@(posedge clk) disable iff (!rst_n)
    (wq_poison_any & txq_wq_valid & wq_rmw_q) == 32'd0);
  a_vis_port_only :
  assert property (@(posedge clk) disable iff (!rst_n)
    qos_wr_ins_valid && txq_wr_ins_ready && qos_wr_ins_src != 2'd0 |=> txq_wr_vis == 8'd0);
  a_fill_no_fwd :
  assert property (@(posedge clk) disable iff (!rst_n)
    qos_rd_ins_valid && txq_rd_ins_ready && qos_rd_ins_kind != 2'd0 |=> !txq_fwd_valid);
  // An internal read at the insert port is a scrub read, because the queue writes RMW fills itself
  a_int_read_scrub :
  assert property (@(posedge clk) disable iff (!rst_n)
    qos_rd_ins_valid && qos_rd_ins_kind == 2'd3 |-> qos_rd_ins_rbl[6]);
  a_fwd_lock :
  assert property (@(posedge clk) disable iff (!rst_n)
    fwd_active_q && txq_wq_valid[fwd_idx_q] |-> txq_wq_lock[fwd_idx_q]);
  a_mrg_lock :
  assert property (@(posedge clk) disable iff (!rst_n)
    mrg_active_q |-> txq_wq_lock[mrg_idx_q] && txq_wq_valid[mrg_idx_q]);
  a_fwd_copy_locked :
  assert property (@(posedge clk) disable iff (!rst_n) fwd_open_q |-> fwd_active_q);
  a_mrg_copy_locked :
  assert property (@(posedge clk) disable iff (!rst_n) mrg_open_q |-> mrg_active_q);

  // One copy of each kind in flight
  a_one_fwd :
  assert property (@(posedge clk) disable iff (!rst_n) txq_fwd_valid |-> !fwd_open_q);
  a_one_mrg :
  assert property (@(posedge clk) disable iff (!rst_n) txq_mrg_valid |-> !mrg_open_q);
  a_copy_kind :
  assert property (@(posedge clk) disable iff (!rst_n) !(txq_mrg_valid && txq_free_valid));

  // Pulses and counts in range
  a_vis_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(txq_wr_vis));
  a_rel_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    txq_rd_rel_cnt <= 2'd2 && txq_wr_rel_cnt <= 2'd2);

endmodule

bind ard_txq ard_txq_sva u_sva (
    .clk                (clk),
    .rst_n              (rst_n),
    .qos_rd_ins_valid   (qos_rd_ins_valid),
    .qos_rd_ins_port    (qos_rd_ins_port),
    .qos_rd_ins_laddr   (qos_rd_ins_laddr),
    .qos_rd_ins_rbl     (qos_rd_ins_rbl),
    .qos_wr_ins_valid   (qos_wr_ins_valid),
    .qos_wr_ins_port    (qos_wr_ins_port),
    .qos_wr_ins_laddr   (qos_wr_ins_laddr),
    .qos_wr_ins_wbl     (qos_wr_ins_wbl),
    .qos_wr_ins_mask    (qos_wr_ins_mask),
    .txq_rd_ins_ready   (txq_rd_ins_ready),
    .txq_wr_ins_ready   (txq_wr_ins_ready),
    .bnk_col_issue_valid(bnk_col_issue_valid),
    .bnk_col_issue_wr   (bnk_col_issue_wr),
    .bnk_col_issue_idx  (bnk_col_issue_idx),
    .axi_merge_done     (axi_merge_done),
    .axi_fwd_done       (axi_fwd_done),
    .txq_rd_alloc_valid (txq_rd_alloc_valid),
    .txq_rd_alloc_idx   (txq_rd_alloc_idx),
    .txq_wr_alloc_valid (txq_wr_alloc_valid),
    .txq_wr_alloc_idx   (txq_wr_alloc_idx),
    .txq_rd_rel_cnt     (txq_rd_rel_cnt),
    .txq_wr_rel_cnt     (txq_wr_rel_cnt),
    .txq_wr_vis         (txq_wr_vis),
    .txq_fwd_valid      (txq_fwd_valid),
    .txq_mrg_valid      (txq_mrg_valid),
    .txq_free_valid     (txq_free_valid),
    .txq_rq_empty       (txq_rq_empty),
    .txq_wq_empty       (txq_wq_empty),
    .txq_rq_valid       (txq_rq_valid),
    .txq_rq_ready       (txq_rq_ready),
    .txq_wq_valid       (txq_wq_valid),
    .txq_wq_ready       (txq_wq_ready),
    .txq_wq_lock        (txq_wq_lock),
    .txq_rd_dep_wr      (txq_rd_dep_wr),
    .txq_wq_blocks_rd   (txq_wq_blocks_rd),
    .qos_rd_ins_kind    (qos_rd_ins_kind),
    .qos_wr_ins_src     (qos_wr_ins_src),
    .qos_wr_ins_rmw     (qos_wr_ins_rmw),
    .rmw_block          (rmw_block),
    .wr_line_waits      (wr_line_waits),
    .qos_wr_ins_line_held(qos_wr_ins_line_held),
    .wq_rmw_q           (wq_rmw_q),
    .txq_wq_poison      (txq_wq_poison),
    .rq_dep_valid_q     (rq_dep_valid_q),
    .wq_young_q         (wq_young_q),
    .wq_pred_valid_q    (wq_pred_valid_q),
    .fwd_active_q       (fwd_active_q),
    .fwd_idx_q          (fwd_idx_q),
    .mrg_active_q       (mrg_active_q),
    .mrg_idx_q          (mrg_idx_q),
    .rq_next_idx_q      (rq_next_idx_q),
    .rq_next_valid_q    (rq_next_valid_q),
    .wq_next_idx_q      (wq_next_idx_q),
    .wq_next_valid_q    (wq_next_valid_q)
);

// Queue-side ECC request checker

module ard_txq_ecc_sva (
    input        clk,
    input        rst_n,
    input        rd_alloc,
    input [ 5:0] rd_alloc_idx,
    input        wr_alloc,
    input [ 4:0] wr_alloc_idx,
    input [63:0] rq_valid,
    input [63:0] rq_dep_valid,
    input [31:0] wq_elig,
    input        ecc_rsp_valid,
    input        ecc_rsp_wr,
    input [ 5:0] ecc_rsp_idx,
    input [63:0] rq_ok_q,
    input [63:0] rq_pinned_q,
    input [63:0] rq_busy_q,
    input [31:0] wq_ok_q,
    input [31:0] wq_busy_q,
    input [31:0] wq_pin_q,
    input [ 5:0] wr_held_cnt_q,
    input        wr_room_q,
    input        ecc_en,
    input        pick_valid_q,
    input        pick_wr_q,
    input [ 5:0] pick_idx_q,
    input        txq_ecc_req_valid,
    input        txq_ecc_req_wr,
    input [ 5:0] txq_ecc_req_idx,
    input        txq_ecc_req_rt,
    input [127:0] rq_kind,
    input [447:0] rq_rbl,
    input [63:0] rq_fill,
    input [63:0] rq_fill_due,
    input [63:0] rq_ecc_wait,
    input [63:0] rmw_inherit_q,
    input [31:0] wq_inherit,
    input [31:0] wq_early_q,
    input [63:0] rq_rt,
    input        wait_q,
    input        wait_wr_q,
    input [ 5:0] wait_idx_q,
    input [ 2:0] wait_tries_q,
    input        wait_frozen_q,
    input        wait_flight_q
);

  logic [63:0] rq_rmw_fill;
  logic [63:0] rq_parent_inherit;

  always_comb begin
    for (int r = 0; r < 64; r++) begin
      rq_rmw_fill[r] = rq_valid[r] && rq_kind[r*2+:2] == 2'd3 && !rq_rbl[r*7+6];
      rq_parent_inherit[r] = wq_inherit[rq_rbl[r*7+:5]];
    end
  end

  // Requests name live entries that still need their line
  a_pick_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    pick_valid_q && !pick_wr_q |-> rq_valid[pick_idx_q] && !rq_dep_valid[pick_idx_q] &&
      !rq_ok_q[pick_idx_q] && !rq_pinned_q[pick_idx_q] && rq_busy_q[pick_idx_q]);
  a_pick_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    pick_valid_q && pick_wr_q |-> !wq_ok_q[pick_idx_q[4:0]] && wq_busy_q[pick_idx_q[4:0]]);
  a_req_follows_pick :
  assert property (@(posedge clk) disable iff (!rst_n)
    pick_valid_q |=> txq_ecc_req_valid && txq_ecc_req_wr == $past(pick_wr_q) &&
      txq_ecc_req_idx == $past(pick_idx_q));

  // Responses only for requests in flight
  a_rsp_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    ecc_rsp_valid && !ecc_rsp_wr |-> rq_busy_q[ecc_rsp_idx] && rq_valid[ecc_rsp_idx]);
  a_rsp_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    ecc_rsp_valid && ecc_rsp_wr |-> wq_busy_q[ecc_rsp_idx[4:0]]);

  // Readiness and pins are kept until the entry is reused
  a_read_ok_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    rq_ok_q != 64'd0 && !rd_alloc |=> (($past(rq_ok_q) & ~rq_ok_q) == 64'd0));
  a_write_ok_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    wq_ok_q != 32'd0 && !wr_alloc |=> (($past(wq_ok_q) & ~wq_ok_q) == 32'd0));
  a_busy_fresh_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_alloc |=> !rq_busy_q[$past(rd_alloc_idx)] && !rq_pinned_q[$past(rd_alloc_idx)]);
  a_busy_fresh_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_alloc |=> !wq_busy_q[$past(wr_alloc_idx)]);

  // Only a write that holds a late read's priority is asked past the cap
  logic [31:0] wq_inherit_prev;
  logic [ 5:0] wr_held_prev;
  always_ff @(posedge clk) begin
    wq_inherit_prev <= wq_inherit;
    wr_held_prev <= wr_held_cnt_q;
  end
  a_write_cap :
  assert property (@(posedge clk) disable iff (!rst_n)
    pick_valid_q && pick_wr_q && !wq_inherit_prev[pick_idx_q[4:0]] |-> wr_held_prev < 6'd8);
  a_write_held_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(wr_held_cnt_q) == $countones(wq_pin_q) + $countones(wq_busy_q));
  a_write_room :
  assert property (@(posedge clk) disable iff (!rst_n) wr_room_q == (wr_held_cnt_q < 6'd8));

  // Track the waiting write's request in flight
  logic        wait_q_prev;
  logic        wait_busy_prev;
  always_ff @(posedge clk) begin
    wait_q_prev <= wait_q;
    wait_busy_prev <= wq_busy_q[wait_idx_q[4:0]];
  end
  a_wait_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
    wait_flight_q |-> wait_q && wait_wr_q && wq_busy_q[wait_idx_q[4:0]]);

  // With ECC off nothing is picked and no lookup waits
  a_ecc_off_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    !ecc_en |=> !pick_valid_q && !wait_q);

  // Only ECC fills and inheriting RMW fills are due through the queue, and only with their check bytes
  a_fill_due_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
    (rq_fill_due & ~(rq_valid & rq_fill) & ~rq_rmw_fill) == 64'd0);
  a_fill_due_bytes :
  assert property (@(posedge clk) disable iff (!rst_n) (rq_fill_due & rq_ecc_wait) == 64'd0);

  // An RMW fill inherits only from a parent that held a late read's priority a cycle earlier
  a_rmw_inherit_parent :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((rmw_inherit_q & rq_valid) & ~($past(rq_parent_inherit) & $past(rq_rmw_fill))) == 64'd0);
  a_rmw_inherit_rt :
  assert property (@(posedge clk) disable iff (!rst_n)
    pick_valid_q && !pick_wr_q && rmw_inherit_q[pick_idx_q] |=> txq_ecc_req_rt);

  // An RMW fill asks for its line only while its parent write holds it
  a_rmw_parent_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    pick_valid_q && !pick_wr_q && rq_rmw_fill[pick_idx_q] |-> wq_ok_q[rq_rbl[pick_idx_q*7+:5]]);

  // After four refusals of the waiting lookup, only it and lookups never refused for the count are picked
  logic        frozen_prev;
  logic        wait_wr_prev;
  logic [ 5:0] wait_idx_prev;
  logic [63:0] rd_free_prev;
  always_ff @(posedge clk) begin
    frozen_prev <= wait_q && wait_tries_q >= 3'd4;
    wait_wr_prev <= wait_wr_q;
    wait_idx_prev <= wait_idx_q;
    rd_free_prev <= rq_rt | rmw_inherit_q | rq_rmw_fill;
  end
  // The kept frozen flag matches the waiting lookup's retry count
  a_frozen_flag :
  assert property (@(posedge clk) disable iff (!rst_n) wait_frozen_q == (wait_q && wait_tries_q >= 3'd4));

  a_wait_frozen :
  assert property (@(posedge clk) disable iff (!rst_n)
    pick_valid_q && frozen_prev |->
      (pick_wr_q ? (wq_inherit_prev[pick_idx_q[4:0]] || (wait_wr_prev && wait_idx_prev[4:0] == pick_idx_q[4:0])) :
                   (rd_free_prev[pick_idx_q] || (!wait_wr_prev && wait_idx_prev == pick_idx_q))));

  // A general write beside a waiting write is picked only while the waiting one is in flight
  a_wait_write_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    pick_valid_q && pick_wr_q && wait_q_prev && wait_wr_prev && !wq_inherit_prev[pick_idx_q[4:0]] &&
      pick_idx_q[4:0] != wait_idx_prev[4:0] |-> wait_busy_prev);

  // Only eligible writes, and parents whose RMW fill waits for no older write, ask for a grant
  a_write_elig :
  assert property (@(posedge clk) disable iff (!rst_n)
    (wq_busy_q & ~wq_ok_q & ~$past(wq_busy_q) & ~$past(wq_elig | wq_early_q)) == 32'd0);

endmodule

bind ard_txq_ecc ard_txq_ecc_sva u_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .rd_alloc         (rd_alloc),
    .rd_alloc_idx     (rd_alloc_idx),
    .wr_alloc         (wr_alloc),
    .wr_alloc_idx     (wr_alloc_idx),
    .rq_valid         (rq_valid),
    .rq_dep_valid     (rq_dep_valid),
    .wq_elig          (wq_elig),
    .ecc_rsp_valid    (ecc_rsp_valid),
    .ecc_rsp_wr       (ecc_rsp_wr),
    .ecc_rsp_idx      (ecc_rsp_idx),
    .rq_ok_q          (rq_ok_q),
    .rq_pinned_q      (rq_pinned_q),
    .rq_busy_q        (rq_busy_q),
    .wq_ok_q          (wq_ok_q),
    .wq_busy_q        (wq_busy_q),
    .wq_pin_q         (wq_pin_q),
    .wr_held_cnt_q    (wr_held_cnt_q),
    .wr_room_q        (wr_room_q),
    .ecc_en           (ecc_en),
    .pick_valid_q     (pick_valid_q),
    .pick_wr_q        (pick_wr_q),
    .pick_idx_q       (pick_idx_q),
    .txq_ecc_req_valid(txq_ecc_req_valid),
    .txq_ecc_req_wr   (txq_ecc_req_wr),
    .txq_ecc_req_idx  (txq_ecc_req_idx),
    .txq_ecc_req_rt   (txq_ecc_req_rt),
    .rq_kind          (rq_kind),
    .rq_rbl           (rq_rbl),
    .rq_fill          (rq_fill),
    .rq_fill_due      (rq_fill_due),
    .rq_ecc_wait      (rq_ecc_wait),
    .rmw_inherit_q    (rmw_inherit_q),
    .wq_inherit       (wq_inherit),
    .wq_early_q       (wq_early_q),
    .rq_rt            (rq_rt),
    .wait_q           (wait_q),
    .wait_wr_q        (wait_wr_q),
    .wait_idx_q       (wait_idx_q),
    .wait_tries_q     (wait_tries_q),
    .wait_frozen_q    (wait_frozen_q),
    .wait_flight_q    (wait_flight_q)
);
