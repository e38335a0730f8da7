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
  reg     [       NSLOT-1:0] sl_split_q;
  reg     [       NSLOT-1:0] sl_rdy_q;
  reg     [       NSLOT-1:0] sl_done_q;
  reg     [NSLOT*INFO_W-1:0] sl_info_q;
  reg     [NSLOT*RING_W-1:0] sl_start_q;
  reg     [NSLOT*LCNT_W-1:0] sl_nlines_q;
  reg     [     NSLOT*7-1:0] sl_first_q;
  reg     [     NSLOT*2-1:0] sl_fbeat_q;

  // Burst being returned
  reg                        re_active_q;
  reg                        re_started_q;
  reg     [      SLOT_W-1:0] re_slot_q;
  reg     [      RING_W-1:0] re_pos_q;
  reg     [      LCNT_W-1:0] re_lidx_q;
  reg     [             6:0] re_line_q;
  reg                        re_line_valid_q;

  // Slot ages as a matrix: bit i*NSLOT+k is set while slot k is older than slot i. It is written
  // when slot i is filled, and keeps the AR order while slots are freed out of order.
  reg     [       NSLOT-1:0] sl_live_q;
  reg     [ NSLOT*NSLOT-1:0] sl_older_q;

  // Bit i*NSLOT+k is set when slots i and k carry the same ID, written as either slot is filled
  reg     [ NSLOT*NSLOT-1:0] sl_same_q;

  // Running slot as a one-hot, zero while no burst runs
  reg     [       NSLOT-1:0] sl_cur_q;
  reg     [      SLOT_W-1:0] sl_tail;
  integer                    sv;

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

  // A burst with an error response is split and ready from its fill
  wire fill_err = (rs_info_data[1:0] != ARD_RESP_OKAY);

  // Oldest slot still being split
  reg [SLOT_W-1:0] sp_slot;
  reg [NSLOT-1:0] sp_hot;
  reg [NSLOT-1:0] sp_open;
  reg sp_blocked;
  integer sa;
  integer sb;

  always @(*) begin
    sp_open = sl_live_q & ~sl_split_q;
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

  // Burst picks
  wire pick_sw_ok;
  wire [SLOT_W-1:0] pick_sw;
  wire [NSLOT-1:0] pick_sw_hot;
  wire pick_ld_ok;
  wire pick_ld_rdy;
  wire [SLOT_W-1:0] pick_ld;
  wire [NSLOT-1:0] pick_ld_hot;

  // Unfinished slots, and those of them not running, kept in registers for the picks
  reg [NSLOT-1:0] sl_open_q;
  reg [NSLOT-1:0] sl_wait_q;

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

  wire [1:0] beat_slice = csr_bl32 ? re_addr_q[5:4] : {1'b0, re_addr_q[4]};
  wire beat_new_acc = csr_bl32 ? (re_addr_q[11:6] != re_next_q[11:6]) :
      (re_addr_q[11:5] != re_next_q[11:5]);
  wire beat_last = (re_left_q == 8'd0);
  wire beat_err = (re_resp_q != ARD_RESP_OKAY);
  wire beat_credit;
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
  wire rel_now = rel_valid_q && rp_free_ready && !rp_rb_valid;
  wire beat_pops = !beat_err && (beat_last || beat_new_acc);
  wire beat_rel_ok = !beat_pops || !rel_valid_q || rel_now;

  // Beats that need no RAM read go straight to the read stage when no request is ahead of them
  wire req_free = !rp_rb_valid || rp_rb_gnt;
  wire beat_direct = beat_err || (line_valid && beat_byp);
  wire beat_ram = !beat_err && line_valid && rp_rb_ready && !beat_byp;
  wire beat_go = re_active_q && beat_credit && beat_rel_ok &&
      ((beat_direct && !rp_rb_valid) || (beat_ram && req_free));
  wire beat_src_err = beat_byp_dp ? dp_rb_wr_err : 1'b0;

  assign rp_lk_line = line_head;
  assign rp_lk_beat = beat_slice;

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
  wire wait_sw = re_active_q && !re_started_q && !(|(sl_rdy_q & sl_cur_q)) && pick_sw_ok;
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
      sl_next[sn*12+:12] = step_addr(
        sl_info_q[sn*INFO_W+14+:12],
        sl_info_q[sn*INFO_W+27+:3],
        sl_info_q[sn*INFO_W+26],
        sl_info_q[sn*INFO_W+2+:12]
      );
    end
  end

  // Next running slot, and the next live and finished slots
  reg [NSLOT-1:0] sl_cur_d;
  reg [NSLOT-1:0] sl_live_d;
  reg [NSLOT-1:0] sl_done_d;
  integer sx;

  always @(*) begin
    sl_cur_d = sl_cur_q;
    if (beat_go) begin
      if (go_ld) begin
        sl_cur_d = pick_ld_hot;
      end else if (beat_last) begin
        sl_cur_d = {NSLOT{1'b0}};
      end
    end else if (wait_sw) begin
      sl_cur_d = pick_sw_hot;
    end else if (idle_ld) begin
      sl_cur_d = pick_ld_hot;
    end
    for (sx = 0; sx < NSLOT; sx = sx + 1) begin
      sl_live_d[sx] = (rs_info_push && (sl_tail == sx[SLOT_W-1:0])) || (sl_live_q[sx] && !sl_done_q[sx]);
      sl_done_d[sx] = re_end && (re_slot_q == sx[SLOT_W-1:0]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      re_active_q  <= 1'b0;
      re_started_q <= 1'b0;
      re_slot_q    <= {SLOT_W{1'b0}};
      sl_cur_q     <= {NSLOT{1'b0}};
      sl_open_q    <= {NSLOT{1'b0}};
      sl_wait_q    <= {NSLOT{1'b0}};
    end else begin
      sl_cur_q  <= sl_cur_d;
      sl_open_q <= sl_live_d & ~sl_done_d;
      sl_wait_q <= sl_live_d & ~sl_done_d & ~sl_cur_d;
      if (beat_go) begin
        if (go_ld) begin
          re_active_q  <= 1'b1;
          re_started_q <= 1'b0;
          re_slot_q    <= pick_ld;
        end else begin
          re_active_q  <= !beat_last;
          re_started_q <= 1'b1;
        end
      end else if (wait_sw) begin
        re_active_q  <= 1'b1;
        re_started_q <= 1'b0;
        re_slot_q    <= pick_sw;
      end else if (idle_ld) begin
        re_active_q  <= 1'b1;
        re_started_q <= 1'b0;
        re_slot_q    <= pick_ld;
      end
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
  wire [RING_W-1:0] rg_alloc;
  wire [RING_W-1:0] pos_link;
  wire [6:0] line_pos;
  wire [6:0] line_link;

  ard_axi_rring #(
      .RING_N(RING_N),
      .RING_W(RING_W)
  ) u_ring (
      .clk         (clk),
      .rst_n       (rst_n),
      .rs_line_push(rs_line_push),
      .rs_line_data(rs_line_data),
      .rs_line_full(rs_line_full),
      .line_pop    (line_pop),
      .re_pos_q    (re_pos_q),
      .rg_alloc    (rg_alloc),
      .pos_link    (pos_link),
      .line_pos    (line_pos),
      .line_link   (line_link)
  );
  wire [RING_W-1:0] pos_stay = stay_new ? rg_alloc : re_pos_q;
  wire [RING_W-1:0] pos_step = step_new ? rg_alloc : pos_link;
  wire [6:0] line_stay = stay_new ? rs_line_data : line_pos;
  wire [6:0] line_step = step_new ? rs_line_data : line_link;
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

  // Pack each slot's load fields
  reg [NSLOT*REC_W-1:0] sl_rec;
  wire [REC_W-1:0] rec_rdy;
  wire [REC_W-1:0] rec_all;
  wire [REC_W-1:0] rec_sw;
  integer si;

  always @(*) begin
    for (si = 0; si < NSLOT; si = si + 1) begin
      sl_rec[si*REC_W+:REC_W] = {
        sl_info_q[si*INFO_W+:STAMP_LSB],
        sl_next[si*12+:12],
        sl_ld_start[si*RING_W+:RING_W],
        sl_ld_line[si*7+:7],
        sl_ld_valid[si]
      };
    end
  end

  ard_axi_rpick #(
      .NSLOT (NSLOT),
      .SLOT_W(SLOT_W),
      .REC_W (REC_W)
  ) u_pick (
      .sl_open_q  (sl_open_q),
      .sl_wait_q  (sl_wait_q),
      .sl_cur_q   (sl_cur_q),
      .sl_older_q (sl_older_q),
      .sl_same_q  (sl_same_q),
      .sl_split   (sl_split_q),
      .sl_rdy     (sl_rdy_q),
      .sl_rec     (sl_rec),
      .pick_sw_ok (pick_sw_ok),
      .pick_sw    (pick_sw),
      .pick_sw_hot(pick_sw_hot),
      .rec_sw     (rec_sw),
      .pick_ld_ok (pick_ld_ok),
      .pick_ld_rdy(pick_ld_rdy),
      .pick_ld    (pick_ld),
      .pick_ld_hot(pick_ld_hot),
      .rec_rdy    (rec_rdy),
      .rec_all    (rec_all)
  );

  // Running burst as one vector: ring position, line count, line valid, line, then the fields
  localparam RUN_W = RING_W + LCNT_W + 1 + 7 + STAMP_LSB + 12;

  function [RUN_W-1:0] run_load;
    input [REC_W-1:0] rec;
    begin
      run_load = {
        rec[8+:RING_W],
        {LCNT_W{1'b0}},
        rec[0],
        rec[1+:7],
        rec[REC_W-1-:STAMP_LSB],
        rec[8+RING_W+:12]
      };
    end
  endfunction

  wire valid_stay = (re_lidx_q < cur_nlines);
  wire valid_step = (lidx_step < cur_nlines);

  // Next burst state for a beat sent, and while a loaded burst waits
  wire [RUN_W-1:0] run_step = {
    beat_pops ? pos_step : pos_stay,
    beat_pops ? lidx_step : re_lidx_q,
    beat_pops ? valid_step : valid_stay,
    beat_pops ? line_step : line_stay,
    re_id_q,
    re_left_q - 8'd1,
    re_size_q,
    re_wrap_q,
    re_next_q,
    re_wmask_q,
    re_resp_q,
    step_addr(re_next_q, re_size_q, re_wrap_q, re_wmask_q)
  };
  wire [RUN_W-1:0] run_hold = {
    pos_stay,
    re_lidx_q,
    valid_stay,
    line_stay,
    re_id_q,
    re_left_q,
    re_size_q,
    re_wrap_q,
    re_addr_q,
    re_wmask_q,
    re_resp_q,
    re_next_q
  };
  wire [RUN_W-1:0] run_wait = wait_sw ? run_load(rec_sw) : run_hold;

  // Load the next burst at the last beat and while none runs, whether or not a burst is allowed,
  // because an idle port reads none of these registers. The wide selects then need no pick, and the
  // ready check only chooses between the two picked records.
  wire [REC_W-1:0] rec_ld = pick_ld_rdy ? rec_rdy : rec_all;
  wire [RUN_W-1:0] run_go = beat_last ? run_load(rec_ld) : run_step;
  wire [RUN_W-1:0] run_nogo = re_active_q ? run_wait : run_load(rec_ld);
  wire [RUN_W-1:0] run_d = beat_go ? run_go : run_nogo;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      re_pos_q        <= {RING_W{1'b0}};
      re_lidx_q       <= {LCNT_W{1'b0}};
      re_line_valid_q <= 1'b0;
    end else begin
      {re_pos_q, re_lidx_q, re_line_valid_q} <= run_d[RUN_W-1-:RING_W+LCNT_W+1];
    end
  end

  always @(posedge clk) begin
    {re_line_q, re_id_q, re_left_q, re_size_q, re_wrap_q, re_addr_q, re_wmask_q, re_resp_q, re_next_q} <=
        run_d[7+STAMP_LSB+12-1:0];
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
        sl_split_q[sl_tail] <= fill_err;
        sl_rdy_q[sl_tail] <= fill_err;
        sl_nlines_q[sl_tail*LCNT_W+:LCNT_W] <= {LCNT_W{1'b0}};
      end
    end
  end

  always @(posedge clk) begin
    if (rs_info_push) begin
      sl_info_q[sl_tail*INFO_W+:INFO_W] <= rs_info_data;
      sl_fbeat_q[sl_tail*2+:2] <= csr_bl32 ? rs_info_data[19:18] : {1'b0, rs_info_data[18]};
    end
    for (sf = 0; sf < NSLOT; sf = sf + 1) begin
      if (rs_line_push && sp_hot[sf] && (sl_nlines_q[sf*LCNT_W+:LCNT_W] == {LCNT_W{1'b0}})) begin
        sl_start_q[sf*RING_W+:RING_W] <= rg_alloc;
        sl_first_q[sf*7+:7] <= rs_line_data;
      end
    end
  end

  ard_axi_rret u_ret (
      .clk           (clk),
      .rst_n         (rst_n),
      .beat_go       (beat_go),
      .beat_ram      (beat_ram),
      .beat_direct   (beat_direct),
      .beat_err      (beat_err),
      .beat_last     (beat_last),
      .beat_byp_dp   (beat_byp_dp),
      .beat_src_err  (beat_src_err),
      .line_head     (line_head),
      .beat_slice    (beat_slice),
      .re_id_q       (re_id_q),
      .re_resp_q     (re_resp_q),
      .re_end        (re_end),
      .re_stamp      (sl_info_q[re_slot_q*INFO_W+STAMP_LSB+:16]),
      .beat_credit   (beat_credit),
      .rp_rb_valid   (rp_rb_valid),
      .rp_rb_line    (rp_rb_line),
      .rp_rb_beat    (rp_rb_beat),
      .rp_rb_gnt     (rp_rb_gnt),
      .rp_rb_err     (rp_rb_err),
      .rb_rd_data    (rb_rd_data),
      .dp_rb_wr_data (dp_rb_wr_data),
      .fwd_wr_data   (fwd_wr_data),
      .s_rvalid      (s_rvalid),
      .s_rready      (s_rready),
      .s_rid         (s_rid),
      .s_rdata       (s_rdata),
      .s_rresp       (s_rresp),
      .s_rlast       (s_rlast),
      .lat_now       (lat_now),
      .axi_rlat_valid(axi_rlat_valid),
      .axi_rlat      (axi_rlat)
  );

endmodule
