// Same-line ordering checker

module ard_txq_order_sva #(
    parameter int RQ_N   = 64,
    parameter int WQ_N   = 32,
    parameter int RQ_CHK = RQ_N,
    parameter int WQ_CHK = WQ_N
) (
    input            clk,
    input            rst_n,
    input            csr_ecc_en,
    input [    27:0] qos_rd_ins_laddr,
    input [     1:0] qos_rd_ins_kind,
    input [    27:0] qos_wr_ins_laddr,
    input [     1:0] qos_wr_ins_src,
    input            qos_wr_ins_rmw,
    input            txq_rd_alloc_valid,
    input [     5:0] txq_rd_alloc_idx,
    input            txq_rd_alloc_int,
    input            txq_wr_alloc_valid,
    input [     4:0] txq_wr_alloc_idx,
    input            bnk_col_issue_valid,
    input            bnk_col_issue_wr,
    input [     5:0] bnk_col_issue_idx,
    input [RQ_N-1:0] txq_rq_valid,
    input [RQ_N-1:0] txq_rq_ready,
    input [WQ_N-1:0] txq_wq_valid,
    input [WQ_N-1:0] txq_wq_ready
);

  // Tag and source kinds of the queue
  localparam [1:0] KIND_ECC_FILL = 2'd2;
  localparam [1:0] SRC_ECC_WB = 2'd1;

  // Line of the insert offered last cycle
  // An ECC fill or write-back names an ECC line, which bit 28 keeps apart from a data line of the same
  // address bits.
  reg [28:0] rd_line_q;
  reg [28:0] wr_line_q;
  reg wr_rmw_q;

  // A sub-word write and its RMW fill become entries in one cycle, and the fill takes the write's line
  wire rmw_pair = txq_wr_alloc_valid && wr_rmw_q && txq_rd_alloc_valid && txq_rd_alloc_int;
  wire [28:0] rd_alloc_line = rmw_pair ? wr_line_q : rd_line_q;

  // Model entries: allocated and not yet issued, with the line and the entries older than each
  reg [RQ_CHK-1:0] rq_live;
  reg [WQ_CHK-1:0] wq_live;
  reg [28:0] rq_line[0:RQ_CHK-1];
  reg [28:0] wq_line[0:WQ_CHK-1];
  reg [WQ_CHK-1:0] rd_after_wr[0:RQ_CHK-1];
  reg [RQ_CHK-1:0] wr_after_rd[0:WQ_CHK-1];
  reg [WQ_CHK-1:0] wr_after_wr[0:WQ_CHK-1];

  // Current view, with this cycle's new entries added
  reg [RQ_CHK-1:0] rq_live_c;
  reg [WQ_CHK-1:0] wq_live_c;
  reg [28:0] rq_line_c[0:RQ_CHK-1];
  reg [28:0] wq_line_c[0:WQ_CHK-1];
  reg [WQ_CHK-1:0] rd_after_wr_c[0:RQ_CHK-1];
  reg [RQ_CHK-1:0] wr_after_rd_c[0:WQ_CHK-1];
  reg [WQ_CHK-1:0] wr_after_wr_c[0:WQ_CHK-1];

  integer r;
  integer w;
  integer v;

  always @(*) begin
    for (r = 0; r < RQ_CHK; r = r + 1) begin
      if (txq_rd_alloc_valid && txq_rd_alloc_idx == r) begin
        rq_live_c[r] = 1'b1;
        rq_line_c[r] = rd_alloc_line;
        rd_after_wr_c[r] = wq_live;
      end else begin
        rq_live_c[r] = rq_live[r];
        rq_line_c[r] = rq_line[r];
        rd_after_wr_c[r] = rd_after_wr[r];
      end
    end
    for (w = 0; w < WQ_CHK; w = w + 1) begin
      if (txq_wr_alloc_valid && txq_wr_alloc_idx == w) begin
        wq_live_c[w] = 1'b1;
        wq_line_c[w] = wr_line_q;
        wr_after_rd_c[w] = rq_live;

        // A read that becomes an entry in the same cycle is the older of the two
        if (txq_rd_alloc_valid && txq_rd_alloc_idx < RQ_CHK) wr_after_rd_c[w][txq_rd_alloc_idx] = 1'b1;
        wr_after_wr_c[w] = wq_live;
      end else begin
        wq_live_c[w] = wq_live[w];
        wq_line_c[w] = wq_line[w];
        wr_after_rd_c[w] = wr_after_rd[w];
        wr_after_wr_c[w] = wr_after_wr[w];
      end
    end

    // A reused index names a new entry, younger than every other
    for (r = 0; r < RQ_CHK; r = r + 1) begin
      if (txq_rd_alloc_valid && txq_rd_alloc_idx == r) begin
        for (w = 0; w < WQ_CHK; w = w + 1)
        if (!(txq_wr_alloc_valid && txq_wr_alloc_idx == w)) wr_after_rd_c[w][r] = 1'b0;
      end
    end
    for (w = 0; w < WQ_CHK; w = w + 1) begin
      if (txq_wr_alloc_valid && txq_wr_alloc_idx == w) begin
        for (r = 0; r < RQ_CHK; r = r + 1) rd_after_wr_c[r][w] = 1'b0;
        for (v = 0; v < WQ_CHK; v = v + 1) if (v != w) wr_after_wr_c[v][w] = 1'b0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_line_q <= 29'd0;
      wr_line_q <= 29'd0;
      wr_rmw_q  <= 1'b0;
      rq_live   <= {RQ_CHK{1'b0}};
      wq_live   <= {WQ_CHK{1'b0}};
      for (r = 0; r < RQ_CHK; r = r + 1) begin
        rq_line[r] <= 29'd0;
        rd_after_wr[r] <= {WQ_CHK{1'b0}};
      end
      for (w = 0; w < WQ_CHK; w = w + 1) begin
        wq_line[w] <= 29'd0;
        wr_after_rd[w] <= {RQ_CHK{1'b0}};
        wr_after_wr[w] <= {WQ_CHK{1'b0}};
      end
    end else begin
      rd_line_q <= {qos_rd_ins_kind == KIND_ECC_FILL, qos_rd_ins_laddr};
      wr_line_q <= {qos_wr_ins_src == SRC_ECC_WB, qos_wr_ins_laddr};
      wr_rmw_q  <= qos_wr_ins_rmw;

      // Keep the current view and retire issued entries
      for (r = 0; r < RQ_CHK; r = r + 1) begin
        rq_live[r] <= rq_live_c[r] &&
            !(bnk_col_issue_valid && !bnk_col_issue_wr && bnk_col_issue_idx == r);
        rq_line[r] <= rq_line_c[r];
        rd_after_wr[r] <= rd_after_wr_c[r];
      end
      for (w = 0; w < WQ_CHK; w = w + 1) begin
        wq_live[w] <= wq_live_c[w] &&
            !(bnk_col_issue_valid && bnk_col_issue_wr && bnk_col_issue_idx[4:0] == w);
        wq_line[w] <= wq_line_c[w];
        wr_after_rd[w] <= wr_after_rd_c[w];
        wr_after_wr[w] <= wr_after_wr_c[w];
      end
    end
  end

  // Look for an entry that is ready past an older same-line entry
  reg raw_bad;
  reg war_bad;
  reg waw_bad;
  reg live_bad;
  always @(*) begin
    raw_bad  = 1'b0;
    war_bad  = 1'b0;
    waw_bad  = 1'b0;
    live_bad = 1'b0;
    for (r = 0; r < RQ_CHK; r = r + 1) begin
      if (txq_rq_valid[r] != rq_live_c[r]) live_bad = 1'b1;
      for (w = 0; w < WQ_CHK; w = w + 1) begin
        if (rq_live_c[r] && wq_live_c[w] && rq_line_c[r] == wq_line_c[w]) begin
          if (rd_after_wr_c[r][w] && txq_rq_ready[r]) raw_bad = 1'b1;
          if (wr_after_rd_c[w][r] && txq_wq_ready[w]) war_bad = 1'b1;
        end
      end
    end
    for (w = 0; w < WQ_CHK; w = w + 1) begin
      if (txq_wq_valid[w] != wq_live_c[w]) live_bad = 1'b1;
      for (v = 0; v < WQ_CHK; v = v + 1) begin
        if (wq_live_c[w] && wq_live_c[v] && wq_line_c[w] == wq_line_c[v] && wr_after_wr_c[w][v] &&
            txq_wq_ready[w])
          waw_bad = 1'b1;
      end
    end
    for (r = RQ_CHK; r < RQ_N; r = r + 1) if (txq_rq_valid[r]) live_bad = 1'b1;
    for (w = WQ_CHK; w < WQ_N; w = w + 1) if (txq_wq_valid[w]) live_bad = 1'b1;
  end

  // Look for two unissued writes of one line, which ECC on never queues
  reg dup_write_bad;
  always @(*) begin
    dup_write_bad = 1'b0;
    for (w = 0; w < WQ_CHK; w = w + 1)
    for (v = 0; v < WQ_CHK; v = v + 1)
    if (v != w && wq_live_c[w] && wq_live_c[v] && wq_line_c[w] == wq_line_c[v]) dup_write_bad = 1'b1;
  end

  // A read and a write of one line never become entries in the same cycle, except an RMW fill and its write
  wire same_cycle_bad = txq_rd_alloc_valid && txq_wr_alloc_valid && rd_line_q == wr_line_q && !rmw_pair;

  // Every sub-word write with ECC on brings its RMW fill
  wire rmw_fill_bad = csr_ecc_en && txq_wr_alloc_valid && wr_rmw_q && !rmw_pair;

  wire check_off = !rst_n;

  a_entries_tracked :
  assert property (@(posedge clk) disable iff (check_off) !live_bad);
  a_one_line_per_cycle :
  assert property (@(posedge clk) disable iff (check_off) !same_cycle_bad);
  a_raw_order :
  assert property (@(posedge clk) disable iff (check_off) !raw_bad);
  a_war_order :
  assert property (@(posedge clk) disable iff (check_off) !war_bad);
  a_waw_order :
  assert property (@(posedge clk) disable iff (check_off) !waw_bad);
  a_rmw_fill_paired :
  assert property (@(posedge clk) disable iff (check_off) !rmw_fill_bad);
  a_ecc_one_write_per_line :
  assert property (@(posedge clk) disable iff (check_off || !csr_ecc_en) !dup_write_bad);

endmodule
