// Same-line dependencies and holds

module ard_txq_dep (
    clk,
    rst_n,
    csr_ecc_en,
    qos_rd_ins_laddr,
    qos_wr_ins_rmw,
    qos_wr_ins_laddr,
    rd_ins_eline,
    wr_ins_eline,
    rd_ins_port,
    wr_ins_port,
    rd_issue_hot,
    wr_issue_hot,
    sch_wq_busy,
    sch_wq_due,
    rq_valid_q,
    rq_eline_q,
    rq_laddr_flat,
    wq_valid_q,
    wq_eline_q,
    wq_port_q,
    wq_lock_q,
    wq_laddr_flat,
    wq_covers_read,
    wq_ins_covers,
    rmw_block,
    rmw_take,
    rd_do_entry,
    wr_do_entry,
    rq_alloc,
    rq_next_idx_q,
    wq_next_idx_q,
    rd_young_idx,
    wr_young_idx,
    wr_young_hot,
    rd_fwd_ok,
    wr_merge_ok,
    wr_adopt,
    wr_line_waits,
    wr_rmw_waits,
    rq_dep_valid_q,
    rq_dep_valid_d,
    rq_dep_keep,
    rd_young_any,
    wr_young_any,
    rq_dep_idx,
    wq_young_q,
    wq_blocks_q,
    wq_pred_valid_q,
    wq_pred_keep,
    wq_pred_idx,
    wq_rdmask_keep,
    wr_older_any,
    rq_war_q
);

  // Only widths of the shared set are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "ard_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam RQ_N = ARD_RQ_N;
  localparam RQ_W = ARD_RQ_W;
  localparam WQ_N = ARD_WQ_N;
  localparam WQ_W = ARD_WQ_W;

  input clk;
  input rst_n;
  input csr_ecc_en;

  input [ARD_LADDR_W-1:0] qos_rd_ins_laddr;
  input qos_wr_ins_rmw;
  input [ARD_LADDR_W-1:0] qos_wr_ins_laddr;
  input rd_ins_eline;
  input wr_ins_eline;
  input rd_ins_port;
  input wr_ins_port;

  input [RQ_N-1:0] rd_issue_hot;
  input [WQ_N-1:0] wr_issue_hot;
  input [WQ_N-1:0] sch_wq_busy;
  input [WQ_N-1:0] sch_wq_due;
  input [RQ_N-1:0] rq_valid_q;
  input [RQ_N-1:0] rq_eline_q;
  input [RQ_N*ARD_LADDR_W-1:0] rq_laddr_flat;
  input [WQ_N-1:0] wq_valid_q;
  input [WQ_N-1:0] wq_eline_q;
  input [WQ_N-1:0] wq_port_q;
  input [WQ_N-1:0] wq_lock_q;
  input [WQ_N*ARD_LADDR_W-1:0] wq_laddr_flat;
  input [WQ_N-1:0] wq_covers_read;
  input [WQ_N-1:0] wq_ins_covers;

  input rmw_block;
  input rmw_take;
  input rd_do_entry;
  input wr_do_entry;
  input rq_alloc;
  input [RQ_W-1:0] rq_next_idx_q;
  input [WQ_W-1:0] wq_next_idx_q;

  output reg [WQ_W-1:0] rd_young_idx;
  output reg [WQ_W-1:0] wr_young_idx;
  output reg [WQ_N-1:0] wr_young_hot;
  output reg rd_fwd_ok;
  output reg wr_merge_ok;
  output reg wr_adopt;
  output reg wr_line_waits;
  output reg wr_rmw_waits;

  output reg [RQ_N-1:0] rq_dep_valid_q;
  output reg [RQ_N-1:0] rq_dep_valid_d;
  output reg [RQ_N-1:0] rq_dep_keep;
  output reg rd_young_any;
  output reg wr_young_any;
  output reg [RQ_N*WQ_W-1:0] rq_dep_idx;
  output reg [WQ_N-1:0] wq_young_q;
  output reg [WQ_N-1:0] wq_blocks_q;
  output reg [WQ_N-1:0] wq_pred_valid_q;
  output reg [WQ_N-1:0] wq_pred_keep;
  output reg [WQ_N*WQ_W-1:0] wq_pred_idx;
  output reg [WQ_N-1:0] wq_rdmask_keep;
  output reg wr_older_any;
  output reg [RQ_N-1:0] rq_war_q;

  // Dependency state
  reg [WQ_W-1:0] rq_dep_idx_q[0:RQ_N-1];
  reg [WQ_W-1:0] wq_pred_idx_q[0:WQ_N-1];
  reg [RQ_N-1:0] wq_rdmask_q[0:WQ_N-1];

  // Insert compare
  reg [WQ_N-1:0] rd_young_hot;
  reg [WQ_N-1:0] wr_line_hot;
  reg [RQ_N-1:0] wr_older_reads;
  reg [WQ_N-1:0] wq_pred_valid_d;
  reg [RQ_N-1:0] rq_war_d;

  integer r;
  integer w;

  // Compare insert lines with every entry. A write issuing this cycle is skipped, because it is no
  // longer a hazard and a pointer to it would dangle once its entry is reused.
  // ECC lines share bits 32:5 with data lines, so their kind is part of the compare.
  always @* begin
    rd_young_idx = {WQ_W{1'b0}};
    wr_young_idx = {WQ_W{1'b0}};
    for (w = 0; w < WQ_N; w = w + 1) begin
      rd_young_hot[w] = wq_valid_q[w] && wq_young_q[w] && !wr_issue_hot[w] &&
          wq_laddr_flat[w*ARD_LADDR_W+:ARD_LADDR_W] == qos_rd_ins_laddr && wq_eline_q[w] == rd_ins_eline;
      wr_line_hot[w] = wq_valid_q[w] && wq_laddr_flat[w*ARD_LADDR_W+:ARD_LADDR_W] == qos_wr_ins_laddr &&
          wq_eline_q[w] == wr_ins_eline;
      wr_young_hot[w] = wr_line_hot[w] && wq_young_q[w] && !wr_issue_hot[w];
      if (rd_young_hot[w]) begin
        rd_young_idx = rd_young_idx | w[WQ_W-1:0];
      end
      if (wr_young_hot[w]) begin
        wr_young_idx = wr_young_idx | w[WQ_W-1:0];
      end
    end
    for (r = 0; r < RQ_N; r = r + 1) begin
      wr_older_reads[r] = rq_valid_q[r] && !rd_issue_hot[r] &&
          rq_laddr_flat[r*ARD_LADDR_W+:ARD_LADDR_W] == qos_wr_ins_laddr && rq_eline_q[r] == wr_ins_eline;
    end
    rd_young_any = |rd_young_hot;
    wr_young_any = |wr_young_hot;
    wr_older_any = |wr_older_reads;
  end

  // Decide forward, merge and hold
  // With ECC on a write that cannot merge also waits for the unissued write of its line, so a read
  // never waits behind a chain of writes. ECC write-backs are exempt, because nothing may hold them.
  // A sub-word write never merges, so its hold skips the merge decision, which keeps that term short
  // on its way into the read free pointer.
  always @* begin
    rd_fwd_ok = rd_ins_port && |(rd_young_hot & wq_covers_read & ~wq_lock_q & ~sch_wq_busy);
    wr_merge_ok = wr_ins_port && !qos_wr_ins_rmw && |(wr_young_hot & wq_port_q & ~wq_lock_q & ~sch_wq_busy & ~wq_blocks_q);
    wr_adopt = |(wr_young_hot & wq_ins_covers);
    wr_line_waits = |(wr_line_hot & wq_blocks_q) ||
        (csr_ecc_en && !wr_ins_eline && |(wr_line_hot & ~wr_issue_hot) && !wr_merge_ok);
    wr_rmw_waits = |(wr_line_hot & wq_blocks_q) || (csr_ecc_en && |(wr_line_hot & ~wr_issue_hot));
  end

  // Compute dependency next state
  always @* begin
    for (r = 0; r < RQ_N; r = r + 1) begin
      rq_dep_keep[r] = rq_dep_valid_q[r] && !wr_issue_hot[rq_dep_idx_q[r]];
      if (rq_alloc && rq_next_idx_q == r[RQ_W-1:0]) begin
        rq_dep_valid_d[r] = rmw_take ? wr_young_any : rd_young_any;
      end else begin
        rq_dep_valid_d[r] = rq_dep_keep[r];
      end
    end
    for (w = 0; w < WQ_N; w = w + 1) begin
      wq_pred_keep[w] = wq_pred_valid_q[w] && !wr_issue_hot[wq_pred_idx_q[w]];
      wq_rdmask_keep[w] = |(wq_rdmask_q[w] & ~rd_issue_hot);
      if (wr_do_entry && wq_next_idx_q == w[WQ_W-1:0]) begin
        wq_pred_valid_d[w] = wr_young_any;
      end else begin
        wq_pred_valid_d[w] = wq_pred_keep[w];
      end
    end
  end

  // Pass an inheriting write's priority to the older reads it waits for
  always @* begin
    rq_war_d = {RQ_N{1'b0}};
    for (w = 0; w < WQ_N; w = w + 1) begin
      if (sch_wq_due[w]) begin
        rq_war_d = rq_war_d | wq_rdmask_q[w];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_war_q <= {RQ_N{1'b0}};
    end else begin
      rq_war_q <= rq_war_d & ~rd_issue_hot;
    end
  end

  // Update read dependencies
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_dep_valid_q <= {RQ_N{1'b0}};
      for (r = 0; r < RQ_N; r = r + 1) begin
        rq_dep_idx_q[r] <= {WQ_W{1'b0}};
      end
    end else begin
      rq_dep_valid_q <= rq_dep_valid_d;
      for (r = 0; r < RQ_N; r = r + 1) begin
        if (rmw_block && rq_next_idx_q == r[RQ_W-1:0]) begin
          rq_dep_idx_q[r] <= wr_young_idx;
        end else if (rd_do_entry && rq_next_idx_q == r[RQ_W-1:0]) begin
          rq_dep_idx_q[r] <= rd_young_idx;
        end
      end
    end
  end

  // Update write dependencies
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wq_young_q <= {WQ_N{1'b0}};
      wq_pred_valid_q <= {WQ_N{1'b0}};
      wq_blocks_q <= {WQ_N{1'b0}};
      for (w = 0; w < WQ_N; w = w + 1) begin
        wq_pred_idx_q[w] <= {WQ_W{1'b0}};
        wq_rdmask_q[w] <= {RQ_N{1'b0}};
      end
    end else begin
      wq_pred_valid_q <= wq_pred_valid_d;
      for (w = 0; w < WQ_N; w = w + 1) begin
        if (wr_do_entry && wq_next_idx_q == w[WQ_W-1:0]) begin
          wq_pred_idx_q[w] <= wr_young_idx;
          wq_rdmask_q[w] <= wr_older_reads;
          wq_young_q[w] <= 1'b1;
          wq_blocks_q[w] <= 1'b0;
        end else begin
          wq_rdmask_q[w] <= wq_rdmask_q[w] & ~rd_issue_hot;

          // Hand the youngest mark of the line to a new entry
          if (wr_issue_hot[w] || (wr_do_entry && wr_young_hot[w])) begin
            wq_young_q[w] <= 1'b0;
          end

          // Mark a write that a new read or RMW fill waits for
          if (wr_issue_hot[w]) begin
            wq_blocks_q[w] <= 1'b0;
          end else if ((rd_do_entry && rd_young_hot[w]) || (rmw_take && wr_young_hot[w])) begin
            wq_blocks_q[w] <= 1'b1;
          end
        end
      end
    end
  end

  // Pack the wait pointers
  always @* begin
    for (r = 0; r < RQ_N; r = r + 1) begin
      rq_dep_idx[r*WQ_W+:WQ_W] = rq_dep_idx_q[r];
    end
    for (w = 0; w < WQ_N; w = w + 1) begin
      wq_pred_idx[w*WQ_W+:WQ_W] = wq_pred_idx_q[w];
    end
  end

endmodule
