// Hazard ordering proof harness: two lines, at most four entries per queue

module fv_txq (
    clk,
    fv_bl32,
    fv_rd_valid,
    fv_rd_line,
    fv_wr_valid,
    fv_wr_line,
    fv_wr_mask,
    fv_pick_valid,
    fv_pick_wr,
    fv_pick_idx,
    fv_res_valid,
    fv_res_issue,
    fv_res_wr,
    fv_res_idx,
    fv_merge_done,
    fv_fwd_done
);

  `include "ard_defs.vh"

  localparam LIMIT = 4;

  input clk;
  input fv_bl32;
  input fv_rd_valid;
  input fv_rd_line;
  input fv_wr_valid;
  input fv_wr_line;
  input [1:0] fv_wr_mask;
  input fv_pick_valid;
  input fv_pick_wr;
  input [ARD_RQ_W-1:0] fv_pick_idx;
  input fv_res_valid;
  input fv_res_issue;
  input fv_res_wr;
  input [ARD_RQ_W-1:0] fv_res_idx;
  input fv_merge_done;
  input fv_fwd_done;

  // Hold reset for the first cycle only
  reg fv_init_q = 1'b1;
  always @(posedge clk) fv_init_q <= 1'b0;
  wire rst_n = !fv_init_q;

  reg  fv_bl32_q;
  always @(posedge clk) fv_bl32_q <= fv_bl32_q;

  // Inserts: one of two lines, a full or partial half per mask bit
  wire [ARD_LADDR_W-1:0] rd_laddr = {{(ARD_LADDR_W - 1) {1'b0}}, fv_rd_line};
  wire [ARD_LADDR_W-1:0] wr_laddr = {{(ARD_LADDR_W - 1) {1'b0}}, fv_wr_line};
  wire [ARD_MASK_W-1:0] wr_mask = {
    {(ARD_MASK_W / 2) {fv_wr_mask[1]}}, {(ARD_MASK_W / 2) {fv_wr_mask[0]}}
  };

  // Scheduler model: pick ready entries, then issue or drop each picked entry once
  reg [ARD_RQ_N-1:0] sch_rq_busy;
  reg [ARD_WQ_N-1:0] sch_wq_busy;
  wire bnk_col_issue_valid = fv_res_valid && fv_res_issue;
  wire bnk_col_drop_valid = fv_res_valid && !fv_res_issue;

  wire txq_rd_ins_ready;
  wire txq_wr_ins_ready;
  wire txq_rd_alloc_valid;
  wire [ARD_RQ_W-1:0] txq_rd_alloc_idx;
  wire [ARD_PORT_W-1:0] txq_rd_alloc_port;
  wire txq_rd_alloc_int;
  wire [ARD_RQ_N-1:0] txq_rq_ecc_wait;
  wire [ARD_RQ_N-1:0] txq_rq_fill_due;
  wire txq_wr_alloc_valid;
  wire [ARD_WQ_W-1:0] txq_wr_alloc_idx;
  wire [ARD_PORT_W-1:0] txq_wr_alloc_port;
  wire [1:0] txq_rd_rel_cnt;
  wire [1:0] txq_wr_rel_cnt;
  wire [ARD_NPORT-1:0] txq_wr_vis;
  wire txq_fwd_valid;
  wire [ARD_WBL_W-1:0] txq_fwd_wbl;
  wire [ARD_RBL_W-1:0] txq_fwd_rbl;
  wire txq_mrg_valid;
  wire [ARD_WBL_W-1:0] txq_mrg_src;
  wire [ARD_WBL_W-1:0] txq_mrg_dst;
  wire [ARD_MASK_W-1:0] txq_mrg_mask;
  wire txq_free_valid;
  wire [ARD_WBL_W-1:0] txq_free_wbl;
  wire txq_rq_empty;
  wire txq_wq_empty;
  wire [ARD_NRANK-1:0] txq_rank_pending;
  wire [ARD_WBL_W-1:0] txq_rmw_wbl;
  wire [ARD_MASK_W-1:0] txq_rmw_mask;
  wire txq_ecc_req_valid;
  wire txq_ecc_req_wr;
  wire [ARD_ECC_REQ_IDX_W-1:0] txq_ecc_req_idx;
  wire [ARD_LADDR_W-1:0] txq_ecc_req_laddr;
  wire txq_ecc_req_rt;
  wire [ARD_PORT_W-1:0] txq_ecc_req_port;
  wire [ARD_RQ_N-1:0] txq_rq_valid;
  wire [ARD_RQ_N-1:0] txq_rq_ready;
  wire [ARD_RQ_N-1:0] txq_rq_hit;
  wire [ARD_RQ_N-1:0] txq_rq_rank;
  wire [ARD_RQ_N*ARD_BANK_W-1:0] txq_rq_bank;
  wire [ARD_RQ_N*ARD_ROW_W-1:0] txq_rq_row;
  wire [ARD_RQ_N*ARD_COL_W-1:0] txq_rq_col;
  wire [ARD_RQ_N*ARD_CLASS_W-1:0] txq_rq_class;
  wire [ARD_RQ_N*ARD_RBL_W-1:0] txq_rq_rbl;
  wire [ARD_RQ_N*ARD_TAG_KIND_W-1:0] txq_rq_kind;
  wire [ARD_WQ_N-1:0] txq_wq_valid;
  wire [ARD_WQ_N-1:0] txq_wq_ready;
  wire [ARD_WQ_N-1:0] txq_wq_hit;
  wire [ARD_WQ_N-1:0] txq_wq_rank;
  wire [ARD_WQ_N*ARD_BANK_W-1:0] txq_wq_bank;
  wire [ARD_WQ_N*ARD_ROW_W-1:0] txq_wq_row;
  wire [ARD_WQ_N*ARD_COL_W-1:0] txq_wq_col;
  wire [ARD_WQ_N*ARD_CLASS_W-1:0] txq_wq_class;
  wire [ARD_WQ_N*ARD_WBL_W-1:0] txq_wq_wbl;
  wire [ARD_WQ_N*ARD_MASK_W-1:0] txq_wq_mask;
  wire [ARD_WQ_N*ARD_WSRC_W-1:0] txq_wq_src;
  wire [ARD_WQ_N*8-1:0] txq_wq_poison;
  wire [ARD_WQ_N-1:0] txq_wq_lock;
  wire txq_rd_dep_wr;
  wire [ARD_WQ_N-1:0] txq_wq_blocks_rd;
  wire [ARD_RQ_N-1:0] txq_rq_dep_valid;
  wire [ARD_RQ_N*ARD_WQ_W-1:0] txq_rq_dep_idx;
  wire [ARD_WQ_N-1:0] txq_wq_pred_valid;
  wire [ARD_WQ_N*ARD_WQ_W-1:0] txq_wq_pred_idx;

  ard_txq u_txq (
      .clk(clk),
      .rst_n(rst_n),
      .csr_bl32(fv_bl32_q),
      .csr_ecc_en(1'b0),
      .qos_rd_ins_valid(fv_rd_valid),
      .qos_rd_ins_port({ARD_PORT_W{1'b0}}),
      .qos_rd_ins_kind(ARD_TAG_PORT),
      .qos_rd_ins_class({ARD_CLASS_W{1'b0}}),
      .qos_rd_ins_laddr(rd_laddr),
      .qos_rd_ins_rank(1'b0),
      .qos_rd_ins_bank({ARD_BANK_W{1'b0}}),
      .qos_rd_ins_row({ARD_ROW_W{1'b0}}),
      .qos_rd_ins_col({ARD_COL_W{1'b0}}),
      .qos_rd_ins_rbl({ARD_RBL_W{1'b0}}),
      .qos_wr_ins_valid(fv_wr_valid),
      .qos_wr_ins_port({ARD_PORT_W{1'b0}}),
      .qos_wr_ins_src(ARD_WSRC_PORT),
      .qos_wr_ins_rmw(1'b0),
      .qos_wr_ins_class({ARD_CLASS_W{1'b0}}),
      .qos_wr_ins_laddr(wr_laddr),
      .qos_wr_ins_rank(1'b0),
      .qos_wr_ins_bank({ARD_BANK_W{1'b0}}),
      .qos_wr_ins_row({ARD_ROW_W{1'b0}}),
      .qos_wr_ins_col({ARD_COL_W{1'b0}}),
      .qos_wr_ins_wbl({ARD_WBL_W{1'b0}}),
      .qos_wr_ins_mask(wr_mask),
      .bnk_open({ARD_NRANK * ARD_NBANK{1'b0}}),
      .bnk_open_row({ARD_NRANK * ARD_NBANK * ARD_ROW_W{1'b0}}),
      .bnk_ev_valid(2'b00),
      .bnk_ev_code({2 * ARD_CMD_W{1'b0}}),
      .bnk_ev_rank(2'b00),
      .bnk_ev_bank({2 * ARD_BANK_W{1'b0}}),
      .bnk_ev_row({2 * ARD_ROW_W{1'b0}}),
      .bnk_ev_ap(2'b00),
      .bnk_col_issue_valid(bnk_col_issue_valid),
      .bnk_col_issue_wr(fv_res_wr),
      .bnk_col_issue_idx(fv_res_idx),
      .bnk_col_drop_valid(bnk_col_drop_valid),
      .bnk_col_drop_wr(fv_res_wr),
      .bnk_col_drop_idx(fv_res_idx),
      .sch_rq_busy(sch_rq_busy),
      .sch_wq_busy(sch_wq_busy),
      .sch_wq_due({ARD_WQ_N{1'b0}}),
      .axi_merge_done(fv_merge_done),
      .axi_fwd_done(fv_fwd_done),
      .qos_wr_hold_busy(1'b0),
      .qos_wr_ins_line_held(1'b0),
      .ecc_rsp_valid(1'b0),
      .ecc_rsp_wr(1'b0),
      .ecc_rsp_idx({ARD_ECC_REQ_IDX_W{1'b0}}),
      .ecc_rsp_ok(1'b0),
      .ecc_rsp_ready(1'b0),
      .ecc_rsp_line({ARD_ECC_LINE_W{1'b0}}),
      .ecc_line_full({ARD_ECC_LINES{1'b0}}),
      .dp_rmw_idx({ARD_WQ_W{1'b0}}),
      .dp_rmw_done_valid(1'b0),
      .dp_rmw_done_idx({ARD_WQ_W{1'b0}}),
      .dp_rmw_done_poison(8'd0),
      .qos_rq_late({ARD_RQ_N{1'b0}}),
      .txq_rd_ins_ready(txq_rd_ins_ready),
      .txq_wr_ins_ready(txq_wr_ins_ready),
      .txq_rd_alloc_valid(txq_rd_alloc_valid),
      .txq_rd_alloc_idx(txq_rd_alloc_idx),
      .txq_rd_alloc_port(txq_rd_alloc_port),
      .txq_rd_alloc_int(txq_rd_alloc_int),
      .txq_wr_alloc_valid(txq_wr_alloc_valid),
      .txq_wr_alloc_idx(txq_wr_alloc_idx),
      .txq_wr_alloc_port(txq_wr_alloc_port),
      .txq_rd_rel_cnt(txq_rd_rel_cnt),
      .txq_wr_rel_cnt(txq_wr_rel_cnt),
      .txq_wr_vis(txq_wr_vis),
      .txq_fwd_valid(txq_fwd_valid),
      .txq_fwd_wbl(txq_fwd_wbl),
      .txq_fwd_rbl(txq_fwd_rbl),
      .txq_mrg_valid(txq_mrg_valid),
      .txq_mrg_src(txq_mrg_src),
      .txq_mrg_dst(txq_mrg_dst),
      .txq_mrg_mask(txq_mrg_mask),
      .txq_free_valid(txq_free_valid),
      .txq_free_wbl(txq_free_wbl),
      .txq_rq_empty(txq_rq_empty),
      .txq_wq_empty(txq_wq_empty),
      .txq_rank_pending(txq_rank_pending),
      .txq_rmw_wbl(txq_rmw_wbl),
      .txq_rmw_mask(txq_rmw_mask),
      .txq_ecc_req_valid(txq_ecc_req_valid),
      .txq_ecc_req_wr(txq_ecc_req_wr),
      .txq_ecc_req_idx(txq_ecc_req_idx),
      .txq_ecc_req_laddr(txq_ecc_req_laddr),
      .txq_ecc_req_rt(txq_ecc_req_rt),
      .txq_ecc_req_port(txq_ecc_req_port),
      .txq_rq_valid(txq_rq_valid),
      .txq_rq_ready(txq_rq_ready),
      .txq_rq_hit(txq_rq_hit),
      .txq_rq_rank(txq_rq_rank),
      .txq_rq_bank(txq_rq_bank),
      .txq_rq_row(txq_rq_row),
      .txq_rq_col(txq_rq_col),
      .txq_rq_class(txq_rq_class),
      .txq_rq_rbl(txq_rq_rbl),
      .txq_rq_kind(txq_rq_kind),
      .txq_rq_ecc_wait(txq_rq_ecc_wait),
      .txq_rq_fill_due(txq_rq_fill_due),
      .txq_wq_valid(txq_wq_valid),
      .txq_wq_ready(txq_wq_ready),
      .txq_wq_hit(txq_wq_hit),
      .txq_wq_rank(txq_wq_rank),
      .txq_wq_bank(txq_wq_bank),
      .txq_wq_row(txq_wq_row),
      .txq_wq_col(txq_wq_col),
      .txq_wq_class(txq_wq_class),
      .txq_wq_wbl(txq_wq_wbl),
      .txq_wq_mask(txq_wq_mask),
      .txq_wq_src(txq_wq_src),
      .txq_wq_poison(txq_wq_poison),
      .txq_wq_lock(txq_wq_lock),
      .txq_wq_ecc_wait(),
      .txq_rd_dep_wr(txq_rd_dep_wr),
      .txq_wq_blocks_rd(txq_wq_blocks_rd),
      .txq_rq_dep_valid(txq_rq_dep_valid),
      .txq_rq_dep_idx(txq_rq_dep_idx),
      .txq_wq_pred_valid(txq_wq_pred_valid),
      .txq_wq_pred_idx(txq_wq_pred_idx)
  );

  // Pick only a ready, idle entry; a write also needs its lock clear
  wire pick_ok = fv_pick_wr ?
      (txq_wq_valid[fv_pick_idx[4:0]] && txq_wq_ready[fv_pick_idx[4:0]] &&
       !txq_wq_lock[fv_pick_idx[4:0]] && !sch_wq_busy[fv_pick_idx[4:0]] && !fv_pick_idx[5]) :
      (txq_rq_valid[fv_pick_idx] && txq_rq_ready[fv_pick_idx] && !sch_rq_busy[fv_pick_idx]);
  wire pick = fv_pick_valid && pick_ok;
  wire res_ok = fv_res_wr ? (sch_wq_busy[fv_res_idx[4:0]] && !fv_res_idx[5] &&
                             (!fv_res_issue || !txq_wq_lock[fv_res_idx[4:0]])) :
      sch_rq_busy[fv_res_idx];
  always @(*) begin
    if (fv_res_valid) assume (res_ok);
    if (fv_pick_valid) assume (pick_ok);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      sch_rq_busy <= {ARD_RQ_N{1'b0}};
      sch_wq_busy <= {ARD_WQ_N{1'b0}};
    end else begin
      if (fv_res_valid && !fv_res_wr) sch_rq_busy[fv_res_idx] <= 1'b0;
      if (fv_res_valid && fv_res_wr) sch_wq_busy[fv_res_idx[4:0]] <= 1'b0;
      if (pick && !fv_pick_wr) sch_rq_busy[fv_pick_idx] <= 1'b1;
      if (pick && fv_pick_wr) sch_wq_busy[fv_pick_idx[4:0]] <= 1'b1;
    end
  end

  // Insert model: hold an offer until taken, and keep each queue at four entries
  reg rd_hold_q;
  reg wr_hold_q;
  reg rd_line_q;
  reg wr_line_q;
  reg [1:0] wr_mask_q;
  reg rd_took_q;
  reg wr_took_q;
  reg [2:0] rd_count_q;
  reg [2:0] wr_count_q;
  wire rd_issue = bnk_col_issue_valid && !fv_res_wr;
  wire wr_issue = bnk_col_issue_valid && fv_res_wr;
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_hold_q  <= 1'b0;
      wr_hold_q  <= 1'b0;
      rd_took_q  <= 1'b0;
      wr_took_q  <= 1'b0;
      rd_count_q <= 3'd0;
      wr_count_q <= 3'd0;
    end else begin
      rd_hold_q <= fv_rd_valid && !txq_rd_ins_ready;
      wr_hold_q <= fv_wr_valid && !txq_wr_ins_ready;
      rd_took_q <= fv_rd_valid && txq_rd_ins_ready;
      wr_took_q <= fv_wr_valid && txq_wr_ins_ready;
      rd_count_q <= rd_count_q + {2'd0, fv_rd_valid && txq_rd_ins_ready} - {2'd0, rd_issue} -
          {2'd0, txq_fwd_valid};
      wr_count_q <= wr_count_q + {2'd0, fv_wr_valid && txq_wr_ins_ready} - {2'd0, wr_issue} -
          {2'd0, wr_took_q && !txq_wr_alloc_valid};
    end
    rd_line_q <= fv_rd_line;
    wr_line_q <= fv_wr_line;
    wr_mask_q <= fv_wr_mask;
  end

  always @(*) begin
    if (rd_hold_q) assume (fv_rd_valid && fv_rd_line == rd_line_q);
    if (wr_hold_q) assume (fv_wr_valid && fv_wr_line == wr_line_q && fv_wr_mask == wr_mask_q);
    if (fv_rd_valid && !rd_hold_q) assume (rd_count_q < LIMIT);
    if (fv_wr_valid && !wr_hold_q) assume (wr_count_q < LIMIT);
    if (fv_wr_valid) assume (fv_wr_mask != 2'b00);
  end

  // Ordering rules over the first eight entries, which are the only ones used
  ard_txq_order_sva #(
      .RQ_N  (ARD_RQ_N),
      .WQ_N  (ARD_WQ_N),
      .RQ_CHK(8),
      .WQ_CHK(8)
  ) u_fv_sva (
      .clk(clk),
      .rst_n(rst_n),
      .csr_ecc_en(1'b0),
      .qos_rd_ins_laddr(rd_laddr),
      .qos_rd_ins_kind(ARD_TAG_PORT),
      .qos_wr_ins_laddr(wr_laddr),
      .qos_wr_ins_src(ARD_WSRC_PORT),
      .qos_wr_ins_rmw(1'b0),
      .txq_rd_alloc_valid(txq_rd_alloc_valid),
      .txq_rd_alloc_idx(txq_rd_alloc_idx),
      .txq_rd_alloc_int(txq_rd_alloc_int),
      .txq_wr_alloc_valid(txq_wr_alloc_valid),
      .txq_wr_alloc_idx(txq_wr_alloc_idx),
      .bnk_col_issue_valid(bnk_col_issue_valid),
      .bnk_col_issue_wr(fv_res_wr),
      .bnk_col_issue_idx(fv_res_idx),
      .txq_rq_valid(txq_rq_valid),
      .txq_rq_ready(txq_rq_ready),
      .txq_wq_valid(txq_wq_valid),
      .txq_wq_ready(txq_wq_ready)
  );

  // Induction helpers, each proved with the ordering rules. The checker's age bits order its live
  // entries as a chain, the queue's wait pointers name the youngest older write of the line, and every
  // older write of that line is the one named or older than it.
  localparam CHK = 8;

  function automatic [ARD_WQ_W-1:0] dep_of(input integer r);
    dep_of = txq_rq_dep_idx[r*ARD_WQ_W+:ARD_WQ_W];
  endfunction

  function automatic [ARD_WQ_W-1:0] pred_of(input integer w);
    pred_of = txq_wq_pred_idx[w*ARD_WQ_W+:ARD_WQ_W];
  endfunction

  function automatic [28:0] rq_line_of(input integer r);
    rq_line_of = {u_txq.rq_eline_q[r], u_txq.rq_laddr_flat[r*ARD_LADDR_W+:ARD_LADDR_W]};
  endfunction

  function automatic [28:0] wq_line_of(input integer w);
    wq_line_of = {u_txq.wq_eline_q[w], u_txq.wq_laddr_flat[w*ARD_LADDR_W+:ARD_LADDR_W]};
  endfunction

  function automatic [3:0] ones(input [CHK-1:0] bits);
    integer i;
    ones = 4'd0;
    for (i = 0; i < CHK; i = i + 1) ones = ones + {3'd0, bits[i]};
  endfunction

  reg inv_line_ok;
  reg inv_age_ok;
  reg inv_raw_ok;
  reg inv_waw_ok;
  reg inv_war_ok;
  reg inv_young_ok;
  reg inv_ready_ok;
  reg inv_busy_ok;
  integer ir;
  integer iw;
  integer iv;

  // Lines, age order and wait pointers of the checked entries
  always @(*) begin
    inv_line_ok = 1'b1;
    inv_age_ok = 1'b1;
    inv_raw_ok = 1'b1;
    inv_waw_ok = 1'b1;
    inv_war_ok = 1'b1;
    inv_young_ok = 1'b1;
    inv_ready_ok = 1'b1;
    inv_busy_ok = 1'b1;
    for (ir = 0; ir < CHK; ir = ir + 1) begin
      if (u_fv_sva.rq_live_c[ir]) begin
        if (u_fv_sva.rq_line_c[ir] != rq_line_of(ir) || u_fv_sva.rq_line_c[ir][28:1] != 28'd0)
          inv_line_ok = 1'b0;
        if (txq_rq_dep_valid[ir] && (dep_of(ir) >= CHK || !u_fv_sva.wq_live_c[dep_of(ir)] ||
            u_fv_sva.wq_line_c[dep_of(ir)] != u_fv_sva.rq_line_c[ir] ||
            !u_fv_sva.rd_after_wr_c[ir][dep_of(ir)]))
          inv_raw_ok = 1'b0;
      end
      for (iw = 0; iw < CHK; iw = iw + 1) begin
        if (u_fv_sva.rq_live_c[ir] && u_fv_sva.wq_live_c[iw]) begin
          if (u_fv_sva.rd_after_wr_c[ir][iw] == u_fv_sva.wr_after_rd_c[iw][ir]) inv_age_ok = 1'b0;
          if (u_fv_sva.rq_line_c[ir] == u_fv_sva.wq_line_c[iw]) begin
            if (u_fv_sva.rd_after_wr_c[ir][iw] && !(txq_rq_dep_valid[ir] && (dep_of(ir) == iw ||
                u_fv_sva.wr_after_wr_c[dep_of(ir)][iw])))
              inv_raw_ok = 1'b0;
            if (u_fv_sva.wr_after_rd_c[iw][ir] && !u_txq.u_ins.u_dep.wq_rdmask_q[iw][ir])
              inv_war_ok = 1'b0;
          end
        end
      end
    end
    for (iw = 0; iw < CHK; iw = iw + 1) begin
      if (u_fv_sva.wq_live_c[iw]) begin
        if (u_fv_sva.wq_line_c[iw] != wq_line_of(iw) || u_fv_sva.wq_line_c[iw][28:1] != 28'd0)
          inv_line_ok = 1'b0;
        if (u_fv_sva.wr_after_wr_c[iw][iw]) inv_age_ok = 1'b0;
        if (txq_wq_pred_valid[iw] && (pred_of(iw) >= CHK || !u_fv_sva.wq_live_c[pred_of(iw)] ||
            u_fv_sva.wq_line_c[pred_of(iw)] != u_fv_sva.wq_line_c[iw] ||
            !u_fv_sva.wr_after_wr_c[iw][pred_of(iw)]))
          inv_waw_ok = 1'b0;
        if (u_txq.wq_young_q[iw] != !(|(u_fv_sva.wq_live_c & younger_than(iw))))
          inv_young_ok = 1'b0;
      end
      for (iv = 0; iv < CHK; iv = iv + 1) begin
        if (iv != iw && u_fv_sva.wq_live_c[iw] && u_fv_sva.wq_live_c[iv]) begin
          if (u_fv_sva.wr_after_wr_c[iw][iv] == u_fv_sva.wr_after_wr_c[iv][iw]) inv_age_ok = 1'b0;
          if (u_fv_sva.wr_after_wr_c[iw][iv] && |(u_fv_sva.wr_after_wr_c[iv] & u_fv_sva.wq_live_c &
              ~u_fv_sva.wr_after_wr_c[iw]))
            inv_age_ok = 1'b0;
          if (u_fv_sva.wq_line_c[iw] == u_fv_sva.wq_line_c[iv] && u_fv_sva.wr_after_wr_c[iw][iv] &&
              !(txq_wq_pred_valid[iw] && (pred_of(iw) == iv || u_fv_sva.wr_after_wr_c[pred_of(iw)][iv])))
            inv_waw_ok = 1'b0;
        end
      end
    end

    // A ready or picked entry waits for nothing
    if (|(txq_rq_ready & ~txq_rq_valid) || |(txq_rq_ready & txq_rq_dep_valid)) inv_ready_ok = 1'b0;
    if (|(txq_wq_ready & ~txq_wq_valid) || |(txq_wq_ready & txq_wq_pred_valid)) inv_ready_ok = 1'b0;
    if (|(sch_rq_busy & ~txq_rq_valid) || |(sch_rq_busy & txq_rq_dep_valid)) inv_busy_ok = 1'b0;
    if (|(sch_wq_busy & ~txq_wq_valid) || |(sch_wq_busy & txq_wq_pred_valid)) inv_busy_ok = 1'b0;
    for (iw = 0; iw < CHK; iw = iw + 1) begin
      if ((txq_wq_ready[iw] || sch_wq_busy[iw]) && |u_txq.u_ins.u_dep.wq_rdmask_q[iw]) begin
        inv_ready_ok = 1'b0;
      end
    end
  end

  // Live writes of an entry's line that are younger than it
  function automatic [CHK-1:0] younger_than(input integer w);
    integer v;
    for (v = 0; v < CHK; v = v + 1)
    younger_than[v] = u_fv_sva.wq_line_c[v] == u_fv_sva.wq_line_c[w] && u_fv_sva.wr_after_wr_c[v][w];
  endfunction

  always @(*) begin
    if (rst_n) begin
      inv_line : assert (inv_line_ok);
      inv_age : assert (inv_age_ok);
      inv_raw : assert (inv_raw_ok);
      inv_waw : assert (inv_waw_ok);
      inv_war : assert (inv_war_ok);
      inv_young : assert (inv_young_ok);
      inv_ready : assert (inv_ready_ok);
      inv_busy : assert (inv_busy_ok);

      // Free pointers name free entries in the checked range
      inv_rq_free : assert (!u_txq.rq_next_valid_q ||
                            (u_txq.rq_next_idx_q < CHK && !txq_rq_valid[u_txq.rq_next_idx_q]));
      inv_wq_free : assert (!u_txq.wq_next_valid_q ||
                            (u_txq.wq_next_idx_q < CHK && !txq_wq_valid[u_txq.wq_next_idx_q]));
      inv_rd_alloc : assert (!txq_rd_alloc_valid ||
                             (txq_rd_alloc_idx < CHK && !u_fv_sva.rq_live[txq_rd_alloc_idx]));
      inv_wr_alloc : assert (!txq_wr_alloc_valid ||
                             (txq_wr_alloc_idx < CHK && !u_fv_sva.wq_live[txq_wr_alloc_idx]));

      // Counts of the insert model
      inv_rd_count : assert (rd_count_q <= LIMIT && {1'b0, rd_count_q} ==
                             ones(txq_rq_valid[CHK-1:0]) + {3'd0, txq_fwd_valid});
      inv_wr_count : assert (wr_count_q <= LIMIT && {1'b0, wr_count_q} ==
                             ones(txq_wq_valid[CHK-1:0]) + {3'd0, wr_took_q && !txq_wr_alloc_valid});
      inv_rd_hold : assert (!rd_hold_q || rd_count_q < LIMIT);
      inv_wr_hold : assert (!wr_hold_q || wr_count_q < LIMIT);
      inv_wr_took : assert (!txq_wr_alloc_valid || wr_took_q);

      // Insert lines and kinds of the checker
      inv_ins_lines : assert (u_fv_sva.rd_line_q[28:1] == 28'd0 && u_fv_sva.wr_line_q[28:1] == 28'd0 &&
                              !u_fv_sva.wr_rmw_q && !txq_rd_alloc_int);
    end
  end

  // Reach each hazard and its release
  always @(*) begin
    if (rst_n) begin
      c_read_waits : cover (txq_rd_dep_wr && txq_rq_valid[1]);
      c_forward : cover (txq_fwd_valid);
      c_merge : cover (txq_mrg_valid);
      c_four_writes : cover (wr_count_q == 3'd4 && txq_wq_ready[3]);
    end
  end

endmodule
