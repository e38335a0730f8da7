// AXI read port: R bursts from the return buffer, in AR order per ID

module ard_axi_rport (
    input          clk,
    input          rst_n,
    input          csr_bl32,
    input          rs_info_push,
    input  [ 45:0] rs_info_data,
    output         rs_info_full,
    input          rs_line_push,
    input  [  6:0] rs_line_data,
    input          rs_line_last,
    output         rs_line_full,
    output [  6:0] rp_lk_line,
    output [  1:0] rp_lk_beat,
    output         rp_rb_valid,
    output [  6:0] rp_rb_line,
    output [  1:0] rp_rb_beat,
    input          rp_rb_gnt,
    input          rp_rb_ready,
    input          rp_rb_err,
    input  [511:0] rb_rd_data,
    output         rp_free_valid,
    output [  6:0] rp_free_line,
    input          rp_free_ready,
    input          dp_rb_wr_valid,
    input  [  6:0] dp_rb_wr_line,
    input  [  1:0] dp_rb_wr_beat,
    input  [127:0] dp_rb_wr_data,
    input          dp_rb_wr_err,
    input          fwd_wr_valid,
    input  [  6:0] fwd_wr_line,
    input  [  1:0] fwd_wr_beat,
    input  [127:0] fwd_wr_data,
    output         s_rvalid,
    input          s_rready,
    output [  7:0] s_rid,
    output [127:0] s_rdata,
    output [  1:0] s_rresp,
    output         s_rlast
);

  // Only part of the shared set is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "ard_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam INFO_W = 46;
  localparam OUT_W = 139;
  localparam OUT_DEPTH = 4;
  localparam NSLOT = 4;
  localparam SLOT_W = 2;
  localparam RING_N = 32;
  localparam RING_W = 5;
  localparam ID_LSB = 38;
  localparam LCNT_W = 8;

  function [11:0] step_addr;
    input [11:0] addr;
    input [2:0] size;
    input wrap;
    input [11:0] wmask;
    reg [11:0] inc;
    reg [11:0] sum;
    begin
      inc = 12'd1 << size;
      sum = (addr & ~(inc - 12'd1)) + inc;
      step_addr = wrap ? ((addr & ~wmask) | (sum & wmask)) : sum;
    end
  endfunction

  // Burst slots in AR order, retired from the head once returned
  reg     [        SLOT_W-1:0] sl_head_q;
  reg     [          SLOT_W:0] sl_count_q;
  reg     [         NSLOT-1:0] sl_split_q;
  reg     [         NSLOT-1:0] sl_rdy_q;
  reg     [         NSLOT-1:0] sl_done_q;
  reg     [  NSLOT*INFO_W-1:0] sl_info_q;
  reg     [  NSLOT*RING_W-1:0] sl_start_q;
  reg     [  NSLOT*LCNT_W-1:0] sl_nlines_q;
  reg     [       NSLOT*7-1:0] sl_first_q;
  reg     [       NSLOT*2-1:0] sl_fbeat_q;

  // Reserved lines in split order. A position is reused only once every older one was returned.
  reg     [      RING_N*7-1:0] rg_line_q;
  reg     [        RING_N-1:0] rg_used_q;
  reg     [          RING_W:0] rg_tail_q;
  reg     [          RING_W:0] rg_free_q;
  wire    [          RING_W:0] rg_fill = rg_tail_q - rg_free_q;

  assign rs_info_full = (sl_count_q == NSLOT[SLOT_W:0]);
  assign rs_line_full = (rg_fill == RING_N[RING_W:0]);

  // Burst being returned
  reg                          re_active_q;
  reg                          re_started_q;
  reg     [        SLOT_W-1:0] re_slot_q;
  reg     [        RING_W-1:0] re_pos_q;
  reg     [        LCNT_W-1:0] re_lidx_q;
  reg     [               6:0] re_line_q;
  reg                          re_line_valid_q;

  // Slot ages, and the oldest slot still being split
  reg     [         NSLOT-1:0] sl_live;
  reg     [   NSLOT*SLOT_W-1:0] age_idx;
  reg     [        SLOT_W-1:0] sl_tail;
  reg     [        SLOT_W-1:0] sp_slot;
  reg                          sp_found;
  reg     [        SLOT_W-1:0] age_slot;
  reg     [        SLOT_W-1:0] idx_i;
  reg     [        SLOT_W-1:0] idx_k;
  reg     [        SLOT_W-1:0] pick_idx;
  integer                      sa;
  integer                      age;
  integer                      other;
  integer                      pa;

  always @(*) begin
    sl_tail  = sl_head_q + sl_count_q[SLOT_W-1:0];
    sl_live  = {NSLOT{1'b0}};
    age_idx  = {NSLOT * SLOT_W{1'b0}};
    sp_slot  = {SLOT_W{1'b0}};
    sp_found = 1'b0;
    for (sa = 0; sa < NSLOT; sa = sa + 1) begin
      age_slot = sl_head_q + sa[SLOT_W-1:0];
      age_idx[sa*SLOT_W+:SLOT_W] = age_slot;
      if (sa[SLOT_W:0] < sl_count_q) begin
        sl_live[age_slot] = 1'b1;
        if (!sp_found && !sl_split_q[age_slot]) begin
          sp_found = 1'b1;
          sp_slot  = age_slot;
        end
      end
    end
  end

  // A burst may start when no older burst of its ID is unfinished, and when it is fully split or is
  // the oldest unfinished burst. A younger burst still waiting for lines is never started, because it
  // could then hold the R channel while older bursts hold the lines it needs.
  reg [NSLOT-1:0] blk_other;
  reg [NSLOT-1:0] blk_cur;
  reg [NSLOT-1:0] el_cur;
  reg [NSLOT-1:0] el_next;
  reg             old_seen_cur;
  reg             old_seen_next;

  always @(*) begin
    blk_other = {NSLOT{1'b0}};
    blk_cur   = {NSLOT{1'b0}};
    for (age = 1; age < NSLOT; age = age + 1) begin
      for (other = 0; other < age; other = other + 1) begin
        idx_i = age_idx[age*SLOT_W+:SLOT_W];
        idx_k = age_idx[other*SLOT_W+:SLOT_W];
        if (sl_live[idx_i] && !sl_done_q[idx_k] &&
            (sl_info_q[idx_k*INFO_W+ID_LSB+:8] == sl_info_q[idx_i*INFO_W+ID_LSB+:8])) begin
          if (re_active_q && (idx_k == re_slot_q)) begin
            blk_cur[idx_i] = 1'b1;
          end else begin
            blk_other[idx_i] = 1'b1;
          end
        end
      end
    end

    el_cur        = {NSLOT{1'b0}};
    el_next       = {NSLOT{1'b0}};
    old_seen_cur  = 1'b0;
    old_seen_next = 1'b0;
    for (age = 0; age < NSLOT; age = age + 1) begin
      idx_i = age_idx[age*SLOT_W+:SLOT_W];
      if (sl_live[idx_i] && !sl_done_q[idx_i]) begin
        if (!(re_active_q && (idx_i == re_slot_q))) begin
          el_cur[idx_i] = !blk_other[idx_i] && !blk_cur[idx_i] &&
              (sl_split_q[idx_i] || !old_seen_cur);
          el_next[idx_i] = !blk_other[idx_i] && (sl_split_q[idx_i] || !old_seen_next);
          old_seen_next = 1'b1;
        end
        old_seen_cur = 1'b1;
      end
    end
  end

  // Switch target: the oldest other burst whose first beat is in the buffer
  reg [SLOT_W-1:0] pick_sw;
  reg              pick_sw_ok;

  // Next burst: the oldest ready one, else the oldest one allowed
  reg [SLOT_W-1:0] pick_ld;
  reg              pick_ld_ok;
  reg              pick_ld_rdy;

  always @(*) begin
    pick_sw     = {SLOT_W{1'b0}};
    pick_sw_ok  = 1'b0;
    pick_ld     = {SLOT_W{1'b0}};
    pick_ld_ok  = 1'b0;
    pick_ld_rdy = 1'b0;
    for (pa = NSLOT - 1; pa >= 0; pa = pa - 1) begin
      pick_idx = age_idx[pa*SLOT_W+:SLOT_W];
      if (el_cur[pick_idx] && sl_rdy_q[pick_idx]) begin
        pick_sw_ok = 1'b1;
        pick_sw    = pick_idx;
      end
      if (el_next[pick_idx] && (sl_rdy_q[pick_idx] || !pick_ld_rdy)) begin
        pick_ld_ok  = 1'b1;
        pick_ld_rdy = sl_rdy_q[pick_idx];
        pick_ld     = pick_idx;
      end
    end
  end

  // Fields of the burst being returned
  reg [7:0] re_id_q;
  // Byte lanes do not matter on the read side
  /* verilator lint_off UNUSEDSIGNAL */
  reg [11:0] re_addr_q;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [11:0] re_next_q;
  reg [2:0] re_size_q;
  reg re_wrap_q;
  reg [11:0] re_wmask_q;
  reg [7:0] re_left_q;
  reg [1:0] re_resp_q;

  // Return buffer read request, arbitrated the cycle after the beat is taken
  reg req_valid_q;
  reg [6:0] req_line_q;
  reg [1:0] req_beat_q;
  reg [1:0] req_resp_q;
  reg req_last_q;
  reg [7:0] req_id_q;

  // Read stage
  reg s1_valid_q;
  reg s1_ram_q;
  reg [1:0] s1_beat_q;
  reg [127:0] s1_data_q;
  reg [1:0] s1_resp_q;
  reg s1_last_q;
  reg [7:0] s1_id_q;

  // Output FIFO, its head drives R
  wire out_valid;
  wire [OUT_W-1:0] out_head;
  // Credits cover the request and read stages, so the FIFO never fills
  /* verilator lint_off UNUSEDSIGNAL */
  wire out_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [OUT_W-1:0] out_data;

  wire [1:0] beat_slice = csr_bl32 ? re_addr_q[5:4] : {1'b0, re_addr_q[4]};
  wire beat_new_acc = csr_bl32 ? (re_addr_q[11:6] != re_next_q[11:6]) :
      (re_addr_q[11:5] != re_next_q[11:5]);
  wire beat_last = (re_left_q == 8'd0);
  wire beat_err = (re_resp_q != ARD_RESP_OKAY);
  reg [2:0] out_credit_q;
  wire beat_credit = (out_credit_q != OUT_DEPTH[2:0]);
  wire line_valid = re_line_valid_q;
  wire [6:0] line_head = re_line_q;
  wire beat_byp_dp = dp_rb_wr_valid && (dp_rb_wr_line == line_head) && (dp_rb_wr_beat == beat_slice);
  wire beat_byp_fwd = fwd_wr_valid && (fwd_wr_line == line_head) && (fwd_wr_beat == beat_slice);
  wire beat_byp = beat_byp_dp || beat_byp_fwd;

  // A line is released only after its last beat was written, because a narrow burst can finish
  // with a line before the DRAM data of that access is complete. One release waits at a time,
  // and never while a read of this port is still pending in the return buffer.
  reg rel_valid_q;
  reg [6:0] rel_line_q;
  wire rel_now = rel_valid_q && rp_free_ready && !req_valid_q;
  wire beat_pops = !beat_err && (beat_last || beat_new_acc);
  wire beat_rel_ok = !beat_pops || !rel_valid_q || rel_now;

  // Beats that need no RAM read go straight to the read stage when no request is ahead of them
  wire req_free = !req_valid_q || rp_rb_gnt;
  wire beat_direct = beat_err || (line_valid && beat_byp);
  wire beat_ram = !beat_err && line_valid && rp_rb_ready && !beat_byp;
  wire beat_go = re_active_q && beat_credit && beat_rel_ok &&
      ((beat_direct && !req_valid_q) || (beat_ram && req_free));
  wire beat_src_err = beat_byp_dp ? dp_rb_wr_err : 1'b0;

  assign rp_lk_line    = line_head;
  assign rp_lk_beat    = beat_slice;
  assign rp_rb_valid   = req_valid_q;
  assign rp_rb_line    = req_line_q;
  assign rp_rb_beat    = req_beat_q;

  wire line_pop = beat_go && beat_pops;

  assign rp_free_valid = rel_now;
  assign rp_free_line  = rel_line_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_valid_q <= 1'b0;
    end else if (line_pop) begin
      rel_valid_q <= 1'b1;
    end else if (rel_now) begin
      rel_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (line_pop) begin
      rel_line_q <= line_head;
    end
  end

  // Load the next burst, also in the cycle the previous one ends, or switch from a burst that has
  // sent nothing and waits to one whose data is in
  wire re_end = beat_go && beat_last;
  wire ld_next = pick_ld_ok && (!re_active_q || re_end);
  wire ld_switch = re_active_q && !re_started_q && !beat_go && !sl_rdy_q[re_slot_q] && pick_sw_ok;
  wire ld = ld_next || ld_switch;
  wire [SLOT_W-1:0] ld_slot = ld_switch ? pick_sw : pick_ld;
  wire [INFO_W-1:0] info_ld = sl_info_q[pick_ld*INFO_W+:INFO_W];
  wire [INFO_W-1:0] info_sw = sl_info_q[pick_sw*INFO_W+:INFO_W];
  wire [11:0] next_ld = step_addr(info_ld[25:14], info_ld[29:27], info_ld[26], info_ld[13:2]);
  wire [11:0] next_sw = step_addr(info_sw[25:14], info_sw[29:27], info_sw[26], info_sw[13:2]);
  wire [INFO_W-1:0] info_sel = ld_switch ? info_sw : info_ld;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      re_active_q  <= 1'b0;
      re_started_q <= 1'b0;
      re_slot_q    <= {SLOT_W{1'b0}};
      req_valid_q  <= 1'b0;
      s1_valid_q   <= 1'b0;
      out_credit_q <= 3'd0;
    end else begin
      if (ld) begin
        re_active_q  <= 1'b1;
        re_started_q <= 1'b0;
        re_slot_q    <= ld_slot;
      end else begin
        if (re_end) begin
          re_active_q <= 1'b0;
        end
        if (beat_go) begin
          re_started_q <= 1'b1;
        end
      end
      if (beat_go && beat_ram) begin
        req_valid_q <= 1'b1;
      end else if (rp_rb_gnt) begin
        req_valid_q <= 1'b0;
      end
      s1_valid_q   <= (beat_go && beat_direct) || rp_rb_gnt;
      out_credit_q <= out_credit_q + {2'd0, beat_go} - {2'd0, s_rready && out_valid};
    end
  end

  // Line of the burst for the next cycle, taken from the ring or from this cycle's push
  wire [SLOT_W-1:0] nx_slot = ld ? ld_slot : re_slot_q;
  wire [LCNT_W-1:0] ld_nlines = sl_nlines_q[ld_slot*LCNT_W+:LCNT_W];
  wire [RING_W-1:0] ld_start = (ld_nlines == {LCNT_W {1'b0}}) ? rg_tail_q[RING_W-1:0] :
      sl_start_q[ld_slot*RING_W+:RING_W];
  wire [RING_W-1:0] nx_pos = ld ? ld_start : (line_pop ? re_pos_q + 1'b1 : re_pos_q);
  wire [LCNT_W-1:0] nx_lidx = ld ? {LCNT_W {1'b0}} : (line_pop ? re_lidx_q + 1'b1 : re_lidx_q);
  wire [LCNT_W-1:0] nx_nlines = sl_nlines_q[nx_slot*LCNT_W+:LCNT_W] +
      {{(LCNT_W - 1) {1'b0}}, rs_line_push && (sp_slot == nx_slot)};
  wire nx_push_here = rs_line_push && (rg_tail_q[RING_W-1:0] == nx_pos);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      re_pos_q        <= {RING_W{1'b0}};
      re_lidx_q       <= {LCNT_W {1'b0}};
      re_line_valid_q <= 1'b0;
    end else begin
      re_pos_q        <= nx_pos;
      re_lidx_q       <= nx_lidx;
      re_line_valid_q <= (nx_lidx < nx_nlines);
    end
  end

  always @(posedge clk) begin
    re_line_q <= nx_push_here ? rs_line_data : rg_line_q[nx_pos*7+:7];
  end

  // Slot table
  integer slot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sl_head_q   <= {SLOT_W{1'b0}};
      sl_count_q  <= {(SLOT_W + 1) {1'b0}};
      sl_split_q  <= {NSLOT{1'b0}};
      sl_rdy_q    <= {NSLOT{1'b0}};
      sl_done_q   <= {NSLOT{1'b0}};
      sl_nlines_q <= {NSLOT * LCNT_W {1'b0}};
    end else begin
      // Retire the head once returned
      if ((sl_count_q != {(SLOT_W + 1) {1'b0}}) && sl_done_q[sl_head_q]) begin
        sl_head_q <= sl_head_q + 1'b1;
      end
      sl_count_q <= sl_count_q + {{SLOT_W{1'b0}}, rs_info_push} -
          {{SLOT_W{1'b0}}, (sl_count_q != {(SLOT_W + 1) {1'b0}}) && sl_done_q[sl_head_q]};

      for (slot = 0; slot < NSLOT; slot = slot + 1) begin
        // First beat written
        if (sl_live[slot] && !sl_rdy_q[slot] &&
            (sl_nlines_q[slot*LCNT_W+:LCNT_W] != {LCNT_W {1'b0}}) &&
            ((dp_rb_wr_valid && (dp_rb_wr_line == sl_first_q[slot*7+:7]) &&
              (dp_rb_wr_beat == sl_fbeat_q[slot*2+:2])) ||
             (fwd_wr_valid && (fwd_wr_line == sl_first_q[slot*7+:7]) &&
              (fwd_wr_beat == sl_fbeat_q[slot*2+:2])))) begin
          sl_rdy_q[slot] <= 1'b1;
        end
      end

      // Count lines as they are split
      if (rs_line_push) begin
        sl_nlines_q[sp_slot*LCNT_W+:LCNT_W] <=
            sl_nlines_q[sp_slot*LCNT_W+:LCNT_W] + 1'b1;
        if (rs_line_last) begin
          sl_split_q[sp_slot] <= 1'b1;
        end
      end

      if (re_end) begin
        sl_done_q[re_slot_q] <= 1'b1;
      end

      // New burst; one with an error response needs no lines
      if (rs_info_push) begin
        sl_split_q[sl_tail] <= (rs_info_data[1:0] != ARD_RESP_OKAY);
        sl_rdy_q[sl_tail] <= (rs_info_data[1:0] != ARD_RESP_OKAY);
        sl_done_q[sl_tail] <= 1'b0;
        sl_nlines_q[sl_tail*LCNT_W+:LCNT_W] <= {LCNT_W {1'b0}};
      end
    end
  end

  always @(posedge clk) begin
    if (rs_info_push) begin
      sl_info_q[sl_tail*INFO_W+:INFO_W] <= rs_info_data;
      sl_fbeat_q[sl_tail*2+:2] <= csr_bl32 ? rs_info_data[19:18] : {1'b0, rs_info_data[18]};
    end
    if (rs_line_push && (sl_nlines_q[sp_slot*LCNT_W+:LCNT_W] == {LCNT_W {1'b0}})) begin
      sl_start_q[sp_slot*RING_W+:RING_W] <= rg_tail_q[RING_W-1:0];
      sl_first_q[sp_slot*7+:7] <= rs_line_data;
    end
    if (rs_line_push) begin
      rg_line_q[rg_tail_q[RING_W-1:0]*7+:7] <= rs_line_data;
    end
  end

  // Ring positions: mark returned lines, reclaim in order
  wire rg_reclaim = (rg_free_q != rg_tail_q) && rg_used_q[rg_free_q[RING_W-1:0]];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_used_q <= {RING_N{1'b0}};
      rg_tail_q <= {(RING_W + 1) {1'b0}};
      rg_free_q <= {(RING_W + 1) {1'b0}};
    end else begin
      if (line_pop) begin
        rg_used_q[re_pos_q] <= 1'b1;
      end
      if (rg_reclaim) begin
        rg_used_q[rg_free_q[RING_W-1:0]] <= 1'b0;
        rg_free_q <= rg_free_q + 1'b1;
      end
      if (rs_line_push) begin
        rg_tail_q <= rg_tail_q + 1'b1;
      end
    end
  end

  // Request and read stage fields
  always @(posedge clk) begin
    if (beat_go && beat_ram) begin
      req_line_q <= line_head;
      req_beat_q <= beat_slice;
      req_resp_q <= rp_rb_err ? ARD_RESP_SLVERR : ARD_RESP_OKAY;
      req_last_q <= beat_last;
      req_id_q   <= re_id_q;
    end
    if (rp_rb_gnt) begin
      s1_ram_q  <= 1'b1;
      s1_beat_q <= req_beat_q;
      s1_resp_q <= req_resp_q;
      s1_last_q <= req_last_q;
      s1_id_q   <= req_id_q;
    end else if (beat_go && beat_direct) begin
      s1_ram_q  <= 1'b0;
      s1_data_q <= beat_err ? 128'd0 : (beat_byp_dp ? dp_rb_wr_data : fwd_wr_data);
      s1_resp_q <= beat_err ? re_resp_q : (beat_src_err ? ARD_RESP_SLVERR : ARD_RESP_OKAY);
      s1_last_q <= beat_last;
      s1_id_q   <= re_id_q;
    end
  end

  always @(posedge clk) begin
    if (ld) begin
      re_id_q    <= info_sel[45:38];
      re_left_q  <= info_sel[37:30];
      re_size_q  <= info_sel[29:27];
      re_wrap_q  <= info_sel[26];
      re_addr_q  <= info_sel[25:14];
      re_next_q  <= ld_switch ? next_sw : next_ld;
      re_wmask_q <= info_sel[13:2];
      re_resp_q  <= info_sel[1:0];
    end else if (beat_go) begin
      re_addr_q <= re_next_q;
      re_next_q <= step_addr(re_next_q, re_size_q, re_wrap_q, re_wmask_q);
      re_left_q <= re_left_q - 8'd1;
    end
  end

  assign out_data = {
    s1_id_q, s1_last_q, s1_resp_q, (s1_ram_q ? rb_rd_data[{s1_beat_q, 7'd0}+:128] : s1_data_q)
  };

  ard_axi_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH),
      .CNT_W(3)
  ) u_out_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (s1_valid_q),
      .push_data (out_data),
      .pop       (s_rready),
      .head_valid(out_valid),
      .head_data (out_head),
      .full      (out_full)
  );

  assign s_rvalid = out_valid;
  assign s_rid    = out_head[138:131];
  assign s_rlast  = out_head[130];
  assign s_rresp  = out_head[129:128];
  assign s_rdata  = out_head[127:0];

endmodule
