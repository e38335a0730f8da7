// AXI read port: R bursts from the return buffer, in AR order per ID

module ard_axi_rport (
    input          clk,
    input          rst_n,
    input          csr_bl32,
    input          rs_info_push,
    input  [ 61:0] rs_info_data,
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
    output         s_rlast,
    input  [ 15:0] lat_now,
    output         axi_rlat_valid,
    output [ 15:0] axi_rlat
);

  // Only part of the shared set is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "ard_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam INFO_W = 62;
  localparam STAMP_LSB = 46;
  localparam OUT_W = 139;
  localparam OUT_DEPTH = 4;
  localparam NSLOT = 4;
  localparam SLOT_W = 2;
  localparam RING_N = 32;
  localparam RING_W = 5;
  localparam ID_LSB = 38;
  localparam LCNT_W = 8;
  localparam REC_W = STAMP_LSB + 12 + RING_W + 7 + 1;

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

  // Burst slots, each freed in the cycle after its last beat is sent
  reg     [         NSLOT-1:0] sl_split_q;
  reg     [         NSLOT-1:0] sl_rdy_q;
  reg     [         NSLOT-1:0] sl_done_q;
  reg     [  NSLOT*INFO_W-1:0] sl_info_q;
  reg     [  NSLOT*RING_W-1:0] sl_start_q;
  reg     [  NSLOT*LCNT_W-1:0] sl_nlines_q;
  reg     [       NSLOT*7-1:0] sl_first_q;
  reg     [       NSLOT*2-1:0] sl_fbeat_q;

  // Reserved lines. Each position links to the next line of its burst and is freed once returned.
  reg     [      RING_N*7-1:0] rg_line_q;
  reg     [ RING_N*RING_W-1:0] rg_link_q;
  reg     [        RING_N-1:0] rg_held_q;
  reg     [        RING_W-1:0] rg_prev_q;
  reg                          rg_ret_q;
  reg     [        RING_W-1:0] rg_ret_pos_q;
  reg     [          RING_W:0] rg_fill_q;
  reg                          rg_full_q;

  assign rs_line_full = rg_full_q;

  // Burst being returned
  reg                          re_active_q;
  reg                          re_started_q;
  reg     [        SLOT_W-1:0] re_slot_q;
  reg     [        RING_W-1:0] re_pos_q;
  reg     [        LCNT_W-1:0] re_lidx_q;
  reg     [               6:0] re_line_q;
  reg                          re_line_valid_q;

  // Slot ages as a matrix: bit i*NSLOT+k is set while slot k is older than slot i. It is written
  // when slot i is filled, and keeps the AR order while slots are freed out of order.
  reg [NSLOT-1:0] sl_live_q;
  reg [NSLOT*NSLOT-1:0] sl_older_q;

  // Bit i*NSLOT+k is set when slots i and k carry the same ID, written as either slot is filled
  reg [NSLOT*NSLOT-1:0] sl_same_q;

  // Running slot as a one-hot, zero while no burst runs
  reg [NSLOT-1:0] sl_cur_q;
  reg [SLOT_W-1:0] sl_tail;
  integer sv;

  // Fill the lowest free slot
  always @(*) begin
    sl_tail = {SLOT_W{1'b0}};
    for (sv = NSLOT - 1; sv >= 0; sv = sv - 1) begin
      if (!sl_live_q[sv]) begin
        sl_tail = sv[SLOT_W-1:0];
      end
    end
  end

  assign rs_info_full = &sl_live_q;

  // A burst with an error response is split and ready from its fill. Both flags read the response
  // kept in the slot, because the response arrives late in the fill cycle.
  reg [NSLOT-1:0] sl_err;
  integer se;

  always @(*) begin
    for (se = 0; se < NSLOT; se = se + 1) begin
      sl_err[se] = (sl_info_q[se*INFO_W+:2] != ARD_RESP_OKAY);
    end
  end

  wire [NSLOT-1:0] sl_split = sl_split_q | sl_err;
  wire [NSLOT-1:0] sl_rdy = sl_rdy_q | sl_err;

  // Fill the lowest free ring position
  reg [RING_W-1:0] rg_alloc;
  integer rv;

  always @(*) begin
    rg_alloc = {RING_W{1'b0}};
    for (rv = RING_N - 1; rv >= 0; rv = rv - 1) begin
      if (!rg_held_q[rv]) begin
        rg_alloc = rv[RING_W-1:0];
      end
    end
  end

  // Oldest slot still being split
  reg [SLOT_W-1:0] sp_slot;
  reg [NSLOT-1:0] sp_hot;
  reg [NSLOT-1:0] sp_open;
  reg sp_blocked;
  integer sa;
  integer sb;

  always @(*) begin
    sp_open = sl_live_q & ~sl_split;
    sp_slot = {SLOT_W{1'b0}};
    sp_hot  = {NSLOT{1'b0}};
    for (sa = 0; sa < NSLOT; sa = sa + 1) begin
      sp_blocked = 1'b0;
      for (sb = 0; sb < NSLOT; sb = sb + 1) begin
        if (sl_older_q[sa*NSLOT+sb] && sp_open[sb]) begin
          sp_blocked = 1'b1;
        end
      end
      sp_hot[sa] = sp_open[sa] && !sp_blocked;
      if (sp_hot[sa]) begin
        sp_slot = sa[SLOT_W-1:0];
      end
    end
  end

  // A burst may start when no older burst of its ID is unfinished, and when it is fully split or is
  // the oldest unfinished burst. A younger burst still waiting for lines is never started, because it
  // could then hold the R channel while older bursts hold the lines it needs.
  wire [NSLOT-1:0] sl_cur = sl_cur_q;
  reg [NSLOT-1:0] sl_open;
  reg [NSLOT-1:0] el_cur;
  reg [NSLOT-1:0] el_next;
  reg blk_other;
  reg blk_cur;
  reg old_seen_cur;
  reg old_seen_next;
  reg same_id;
  integer age;
  integer other;

  always @(*) begin
    for (age = 0; age < NSLOT; age = age + 1) begin
      sl_open[age] = sl_live_q[age] && !sl_done_q[age];
    end
    for (age = 0; age < NSLOT; age = age + 1) begin
      blk_other     = 1'b0;
      blk_cur       = 1'b0;
      old_seen_cur  = 1'b0;
      old_seen_next = 1'b0;
      for (other = 0; other < NSLOT; other = other + 1) begin
        same_id = sl_same_q[age*NSLOT+other];
        if (sl_older_q[age*NSLOT+other] && sl_open[other]) begin
          old_seen_cur = 1'b1;
          if (sl_cur[other]) begin
            blk_cur = blk_cur || same_id;
          end else begin
            blk_other     = blk_other || same_id;
            old_seen_next = 1'b1;
          end
        end
      end
      el_cur[age] = sl_open[age] && !sl_cur[age] && !blk_other && !blk_cur &&
          (sl_split[age] || !old_seen_cur);
      el_next[age] = sl_open[age] && !sl_cur[age] && !blk_other &&
          (sl_split[age] || !old_seen_next);
    end
  end

  // Switch target: the oldest other burst whose first beat is in the buffer
  wire [NSLOT-1:0] sw_set = el_cur & sl_rdy;
  reg [NSLOT-1:0] pick_sw_hot;
  reg [SLOT_W-1:0] pick_sw;
  wire pick_sw_ok = (sw_set != {NSLOT{1'b0}});

  // Next burst: the oldest ready one, else the oldest one allowed
  wire [NSLOT-1:0] ld_rdy_set = el_next & sl_rdy;
  wire [NSLOT-1:0] ld_set = (ld_rdy_set != {NSLOT{1'b0}}) ? ld_rdy_set : el_next;
  reg [NSLOT-1:0] pick_ld_hot;
  reg [SLOT_W-1:0] pick_ld;
  wire pick_ld_ok = (el_next != {NSLOT{1'b0}});
  reg sw_younger;
  reg ld_younger;
  integer pa;
  integer pb;

  always @(*) begin
    pick_sw = {SLOT_W{1'b0}};
    pick_ld = {SLOT_W{1'b0}};
    for (pa = 0; pa < NSLOT; pa = pa + 1) begin
      sw_younger = 1'b0;
      ld_younger = 1'b0;
      for (pb = 0; pb < NSLOT; pb = pb + 1) begin
        if (sl_older_q[pa*NSLOT+pb] && sw_set[pb]) begin
          sw_younger = 1'b1;
        end
        if (sl_older_q[pa*NSLOT+pb] && ld_set[pb]) begin
          ld_younger = 1'b1;
        end
      end
      pick_sw_hot[pa] = sw_set[pa] && !sw_younger;
      pick_ld_hot[pa] = ld_set[pa] && !ld_younger;
      if (pick_sw_hot[pa]) begin
        pick_sw = pa[SLOT_W-1:0];
      end
      if (pick_ld_hot[pa]) begin
        pick_ld = pa[SLOT_W-1:0];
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

  // Output FIFO, its head drives R. R ready moves only its read pointer.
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
  // sent nothing and waits to one whose data is in. Each case is formed for a beat sent and for
  // none, and the beat picks late in the cycle, since it waits on the return buffer's lookup.
  wire re_end = beat_go && beat_last;
  wire go_ld = pick_ld_ok && beat_last;
  wire idle_ld = pick_ld_ok && !re_active_q;
  wire wait_sw = re_active_q && !re_started_q && !(|(sl_rdy & sl_cur)) && pick_sw_ok;
  wire ld_switch = !beat_go && wait_sw;
  // The bound checker reads the load and its slot
  /* verilator lint_off UNUSEDSIGNAL */
  wire ld = beat_go ? go_ld : (wait_sw || idle_ld);
  wire [SLOT_W-1:0] ld_slot = ld_switch ? pick_sw : pick_ld;
  /* verilator lint_on UNUSEDSIGNAL */

  // Form each slot's second beat address ahead of the pick
  reg [NSLOT*12-1:0] sl_next;
  integer sn;

  always @(*) begin
    for (sn = 0; sn < NSLOT; sn = sn + 1) begin
      sl_next[sn*12+:12] = step_addr(sl_info_q[sn*INFO_W+14+:12], sl_info_q[sn*INFO_W+27+:3],
                                     sl_info_q[sn*INFO_W+26], sl_info_q[sn*INFO_W+2+:12]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      re_active_q  <= 1'b0;
      re_started_q <= 1'b0;
      re_slot_q    <= {SLOT_W{1'b0}};
      sl_cur_q     <= {NSLOT{1'b0}};
      req_valid_q  <= 1'b0;
      s1_valid_q   <= 1'b0;
      out_credit_q <= 3'd0;
    end else begin
      if (beat_go) begin
        if (go_ld) begin
          re_active_q  <= 1'b1;
          re_started_q <= 1'b0;
          re_slot_q    <= pick_ld;
          sl_cur_q     <= pick_ld_hot;
        end else begin
          re_active_q  <= !beat_last;
          re_started_q <= 1'b1;
          if (beat_last) begin
            sl_cur_q <= {NSLOT{1'b0}};
          end
        end
      end else if (wait_sw) begin
        re_active_q  <= 1'b1;
        re_started_q <= 1'b0;
        re_slot_q    <= pick_sw;
        sl_cur_q     <= pick_sw_hot;
      end else if (idle_ld) begin
        re_active_q  <= 1'b1;
        re_started_q <= 1'b0;
        re_slot_q    <= pick_ld;
        sl_cur_q     <= pick_ld_hot;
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

  // Line of the burst for the next cycle. The loaded slot's first line is kept beside the ring, and
  // both ring positions that the running burst can move to are read before the beat is known. A line
  // not yet split lands in the free position that the ring offers in that cycle, which can change
  // while the burst waits, so the wait follows it.
  wire [LCNT_W-1:0] lidx_step = re_lidx_q + 1'b1;
  wire [LCNT_W-1:0] cur_split = sl_nlines_q[re_slot_q*LCNT_W+:LCNT_W];
  wire sp_cur = rs_line_push && (sp_slot == re_slot_q);
  wire [LCNT_W-1:0] cur_nlines = cur_split + {{(LCNT_W - 1) {1'b0}}, sp_cur};
  wire stay_new = (re_lidx_q == cur_split);
  wire step_new = (lidx_step == cur_split);
  wire [RING_W-1:0] pos_link = rg_link_q[re_pos_q*RING_W+:RING_W];
  wire [RING_W-1:0] pos_stay = stay_new ? rg_alloc : re_pos_q;
  wire [RING_W-1:0] pos_step = step_new ? rg_alloc : pos_link;
  wire [6:0] line_stay = stay_new ? rs_line_data : rg_line_q[re_pos_q*7+:7];
  wire [6:0] line_step = step_new ? rs_line_data : rg_line_q[pos_link*7+:7];
  wire [6:0] line_tail = rs_line_data;
  reg [NSLOT*RING_W-1:0] sl_ld_start;
  reg [NSLOT*7-1:0] sl_ld_line;
  reg [NSLOT-1:0] sl_ld_valid;
  reg sl_empty;
  integer sd;

  always @(*) begin
    for (sd = 0; sd < NSLOT; sd = sd + 1) begin
      sl_empty = (sl_nlines_q[sd*LCNT_W+:LCNT_W] == {LCNT_W{1'b0}});
      sl_ld_start[sd*RING_W+:RING_W] = sl_empty ? rg_alloc : sl_start_q[sd*RING_W+:RING_W];
      sl_ld_line[sd*7+:7] = sl_empty ? line_tail : sl_first_q[sd*7+:7];
      sl_ld_valid[sd] = !sl_empty || (rs_line_push && sp_hot[sd]);
    end
  end

  // Select the fields of both candidate bursts with the one-hot picks, which come before their
  // encoded form
  reg [NSLOT*REC_W-1:0] sl_rec;
  reg [REC_W-1:0] rec_ld;
  reg [REC_W-1:0] rec_sw;
  integer si;

  always @(*) begin
    rec_ld = {REC_W{1'b0}};
    rec_sw = {REC_W{1'b0}};
    for (si = 0; si < NSLOT; si = si + 1) begin
      sl_rec[si*REC_W+:REC_W] = {
        sl_info_q[si*INFO_W+:STAMP_LSB],
        sl_next[si*12+:12],
        sl_ld_start[si*RING_W+:RING_W],
        sl_ld_line[si*7+:7],
        sl_ld_valid[si]
      };
      rec_ld = rec_ld | ({REC_W{pick_ld_hot[si]}} & sl_rec[si*REC_W+:REC_W]);
      rec_sw = rec_sw | ({REC_W{pick_sw_hot[si]}} & sl_rec[si*REC_W+:REC_W]);
    end
  end

  wire [STAMP_LSB-1:0] info_ld;
  wire [STAMP_LSB-1:0] info_sw;
  wire [11:0] next_ld;
  wire [11:0] next_sw;
  wire [RING_W-1:0] start_ld;
  wire [RING_W-1:0] start_sw;
  wire [6:0] first_ld;
  wire [6:0] first_sw;
  wire valid_ld;
  wire valid_sw;
  assign {info_ld, next_ld, start_ld, first_ld, valid_ld} = rec_ld;
  assign {info_sw, next_sw, start_sw, first_sw, valid_sw} = rec_sw;

  wire valid_stay = (re_lidx_q < cur_nlines);
  wire valid_step = (lidx_step < cur_nlines);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      re_pos_q        <= {RING_W{1'b0}};
      re_lidx_q       <= {LCNT_W {1'b0}};
      re_line_valid_q <= 1'b0;
    end else if (beat_go) begin
      if (go_ld) begin
        re_pos_q        <= start_ld;
        re_lidx_q       <= {LCNT_W {1'b0}};
        re_line_valid_q <= valid_ld;
      end else if (beat_pops) begin
        re_pos_q        <= pos_step;
        re_lidx_q       <= lidx_step;
        re_line_valid_q <= valid_step;
      end else begin
        re_pos_q        <= pos_stay;
        re_line_valid_q <= valid_stay;
      end
    end else if (wait_sw) begin
      re_pos_q        <= start_sw;
      re_lidx_q       <= {LCNT_W {1'b0}};
      re_line_valid_q <= valid_sw;
    end else if (idle_ld) begin
      re_pos_q        <= start_ld;
      re_lidx_q       <= {LCNT_W {1'b0}};
      re_line_valid_q <= valid_ld;
    end else begin
      re_pos_q        <= pos_stay;
      re_line_valid_q <= valid_stay;
    end
  end

  // Pick the line for a beat sent and for none, then select by the beat
  wire [6:0] line_go = go_ld ? first_ld : beat_pops ? line_step : line_stay;
  wire [6:0] line_wait = wait_sw ? first_sw : idle_ld ? first_ld : line_stay;

  always @(posedge clk) begin
    re_line_q <= beat_go ? line_go : line_wait;
  end

  // Slot table
  integer slot;
  integer sc;
  integer sf;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sl_split_q  <= {NSLOT{1'b0}};
      sl_rdy_q    <= {NSLOT{1'b0}};
      sl_done_q   <= {NSLOT{1'b0}};
      sl_nlines_q <= {NSLOT * LCNT_W {1'b0}};
      sl_live_q   <= {NSLOT{1'b0}};
      sl_older_q  <= {NSLOT * NSLOT{1'b0}};
      sl_same_q   <= {NSLOT * NSLOT{1'b0}};
    end else begin
      for (slot = 0; slot < NSLOT; slot = slot + 1) begin
        // First beat written
        if (sl_live_q[slot] && !sl_rdy_q[slot] &&
            (sl_nlines_q[slot*LCNT_W+:LCNT_W] != {LCNT_W {1'b0}}) &&
            ((dp_rb_wr_valid && (dp_rb_wr_line == sl_first_q[slot*7+:7]) &&
              (dp_rb_wr_beat == sl_fbeat_q[slot*2+:2])) ||
             (fwd_wr_valid && (fwd_wr_line == sl_first_q[slot*7+:7]) &&
              (fwd_wr_beat == sl_fbeat_q[slot*2+:2])))) begin
          sl_rdy_q[slot] <= 1'b1;
        end
      end

      // Count lines as they are split
      for (slot = 0; slot < NSLOT; slot = slot + 1) begin
        if (rs_line_push && sp_hot[slot]) begin
          sl_nlines_q[slot*LCNT_W+:LCNT_W] <= sl_nlines_q[slot*LCNT_W+:LCNT_W] + 1'b1;
          if (rs_line_last) begin
            sl_split_q[slot] <= 1'b1;
          end
        end
      end

      // Mark the slot with its last beat, free it in the next cycle
      for (slot = 0; slot < NSLOT; slot = slot + 1) begin
        if (sl_done_q[slot]) begin
          sl_live_q[slot] <= 1'b0;
          sl_done_q[slot] <= 1'b0;
        end
      end
      if (re_end) begin
        sl_done_q[re_slot_q] <= 1'b1;
      end

      // New burst, younger than every live slot
      if (rs_info_push) begin
        sl_live_q[sl_tail] <= 1'b1;
        for (slot = 0; slot < NSLOT; slot = slot + 1) begin
          for (sc = 0; sc < NSLOT; sc = sc + 1) begin
            if (sl_tail == slot[SLOT_W-1:0]) begin
              sl_older_q[slot*NSLOT+sc] <= sl_live_q[sc];
              sl_same_q[slot*NSLOT+sc]  <= (rs_info_data[ID_LSB+:8] == sl_info_q[sc*INFO_W+ID_LSB+:8]);
            end else if (sl_tail == sc[SLOT_W-1:0]) begin
              sl_older_q[slot*NSLOT+sc] <= 1'b0;
              sl_same_q[slot*NSLOT+sc]  <= (rs_info_data[ID_LSB+:8] == sl_info_q[slot*INFO_W+ID_LSB+:8]);
            end
          end
        end
        sl_split_q[sl_tail] <= 1'b0;
        sl_rdy_q[sl_tail] <= 1'b0;
        sl_nlines_q[sl_tail*LCNT_W+:LCNT_W] <= {LCNT_W {1'b0}};
      end
    end
  end

  always @(posedge clk) begin
    if (rs_info_push) begin
      sl_info_q[sl_tail*INFO_W+:INFO_W] <= rs_info_data;
      sl_fbeat_q[sl_tail*2+:2] <= csr_bl32 ? rs_info_data[19:18] : {1'b0, rs_info_data[18]};
    end
    for (sf = 0; sf < NSLOT; sf = sf + 1) begin
      if (rs_line_push && sp_hot[sf] && (sl_nlines_q[sf*LCNT_W+:LCNT_W] == {LCNT_W {1'b0}})) begin
        sl_start_q[sf*RING_W+:RING_W] <= rg_alloc;
        sl_first_q[sf*7+:7] <= rs_line_data;
      end
    end
    if (rs_line_push) begin
      rg_line_q[rg_alloc*7+:7] <= rs_line_data;
      rg_link_q[rg_prev_q*RING_W+:RING_W] <= rg_alloc;
    end
  end

  // Ring positions: hold on split, free in the cycle after the line was returned, which keeps the
  // late beat decision off the full flag. The fill count and the full flag are kept in registers,
  // because the split unit's line push depends on the flag in the same cycle.
  wire [RING_W:0] rg_fill_next = rg_fill_q + {{RING_W{1'b0}}, rs_line_push} -
      {{RING_W{1'b0}}, rg_ret_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_held_q    <= {RING_N{1'b0}};
      rg_prev_q    <= {RING_W{1'b0}};
      rg_ret_q     <= 1'b0;
      rg_ret_pos_q <= {RING_W{1'b0}};
      rg_fill_q    <= {(RING_W + 1) {1'b0}};
      rg_full_q    <= 1'b0;
    end else begin
      rg_fill_q <= rg_fill_next;
      rg_full_q <= (rg_fill_next == RING_N[RING_W:0]);
      rg_ret_q  <= line_pop;
      if (line_pop) begin
        rg_ret_pos_q <= re_pos_q;
      end
      if (rs_line_push) begin
        rg_held_q[rg_alloc] <= 1'b1;
        rg_prev_q <= rg_alloc;
      end
      if (rg_ret_q) begin
        rg_held_q[rg_ret_pos_q] <= 1'b0;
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

  // Load the burst fields, or step them with each beat
  wire [STAMP_LSB-1:0] info_wait = wait_sw ? info_sw : info_ld;
  wire [11:0] next_wait = wait_sw ? next_sw : next_ld;
  wire [11:0] next_step = step_addr(re_next_q, re_size_q, re_wrap_q, re_wmask_q);

  always @(posedge clk) begin
    if (beat_go) begin
      if (go_ld) begin
        re_id_q    <= info_ld[45:38];
        re_left_q  <= info_ld[37:30];
        re_size_q  <= info_ld[29:27];
        re_wrap_q  <= info_ld[26];
        re_addr_q  <= info_ld[25:14];
        re_next_q  <= next_ld;
        re_wmask_q <= info_ld[13:2];
        re_resp_q  <= info_ld[1:0];
      end else begin
        re_addr_q <= re_next_q;
        re_next_q <= next_step;
        re_left_q <= re_left_q - 8'd1;
      end
    end else if (wait_sw || idle_ld) begin
      re_id_q    <= info_wait[45:38];
      re_left_q  <= info_wait[37:30];
      re_size_q  <= info_wait[29:27];
      re_wrap_q  <= info_wait[26];
      re_addr_q  <= info_wait[25:14];
      re_next_q  <= next_wait;
      re_wmask_q <= info_wait[13:2];
      re_resp_q  <= info_wait[1:0];
    end
  end

  assign out_data = {
    s1_id_q, s1_last_q, s1_resp_q, (s1_ram_q ? rb_rd_data[{s1_beat_q, 7'd0}+:128] : s1_data_q)
  };

  ard_axi_ring #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH),
      .PTR_W(2),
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

  // Read latency: AR handshake stamp of each burst whose last beat is on its way to R
  wire        stamp_valid;
  wire [15:0] stamp_head;
  // Credits bound the bursts in flight to the FIFO depth
  /* verilator lint_off UNUSEDSIGNAL */
  wire        stamp_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire        r_last_go = out_valid && s_rready && out_head[130];
  reg         rlat_valid_q;
  reg  [15:0] rlat_q;

  ard_axi_ring #(
      .WIDTH(16),
      .DEPTH(OUT_DEPTH),
      .PTR_W(2),
      .CNT_W(3)
  ) u_stamp_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (re_end),
      .push_data (sl_info_q[re_slot_q*INFO_W+STAMP_LSB+:16]),
      .pop       (r_last_go),
      .head_valid(stamp_valid),
      .head_data (stamp_head),
      .full      (stamp_full)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rlat_valid_q <= 1'b0;
    end else begin
      rlat_valid_q <= r_last_go && stamp_valid;
    end
  end

  always @(posedge clk) begin
    if (r_last_go) begin
      rlat_q <= lat_now - stamp_head;
    end
  end

  assign axi_rlat_valid = rlat_valid_q;
  assign axi_rlat = rlat_q;

  assign s_rvalid = out_valid;
  assign s_rid    = out_head[138:131];
  assign s_rlast  = out_head[130];
  assign s_rresp  = out_head[129:128];
  assign s_rdata  = out_head[127:0];

endmodule
