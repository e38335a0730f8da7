// Performance counters

module ard_csr_cnt (
    input             clk,
    input             rst_n,
    input             cnt_clear,
    input             cnt_freeze,
    input             cnt_lo_read,
    input             csr_bl32,
    // Only six fields of the active timing set are used
    /* verilator lint_off UNUSEDSIGNAL */
    input     [511:0] csr_tim_act,
    /* verilator lint_on UNUSEDSIGNAL */
    input     [ 15:0] csr_qos_class,
    input             seq_running,
    input             txq_rq_empty,
    input             txq_wq_empty,
    input             sch_row_hit_any,
    input     [  1:0] phy_cmd_valid,
    input     [  7:0] phy_cmd_code,
    input     [  1:0] phy_cmd_rank,
    input     [  1:0] phy_cmd_bl32,
    input             phy_wr_valid,
    input     [ 15:0] phy_wr_mask,
    input     [  7:0] axi_rd_waste_valid,
    input     [ 55:0] axi_rd_waste,
    input     [  7:0] axi_rlat_valid,
    input     [127:0] axi_rlat,
    input     [  1:0] dp_ecc_ce,
    input     [  1:0] dp_ecc_ue,
    input             cnt_bound_wr,
    input     [  2:0] cnt_bound_idx,
    input     [ 15:0] cnt_bound_data,
    input     [  1:0] cnt_bound_strb,
    input             cnt_rd_grp,
    input     [  4:0] cnt_rd_word,
    output reg [31:0] cnt_rd_data
);

  // Only the command codes, classes and timing fields of the shared set are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "ard_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Category bits of a data-bus cycle
  localparam CAT_N = 7;
  localparam CAT_RD = 0;
  localparam CAT_WR = 1;
  localparam CAT_REF = 2;
  localparam CAT_TURN = 3;
  localparam CAT_BANK = 4;
  localparam CAT_CMD = 5;
  localparam CAT_NOREQ = 6;

  // Timing fields used here
  wire [15:0] t_rfcab = csr_tim_act[ARD_T_RFCAB*ARD_TIM_W+:ARD_TIM_W];
  wire [15:0] t_rfcpb = csr_tim_act[ARD_T_RFCPB*ARD_TIM_W+:ARD_TIM_W];
  wire [15:0] t_xsr = csr_tim_act[ARD_T_XSR*ARD_TIM_W+:ARD_TIM_W];
  wire [15:0] t_wtrl = csr_tim_act[ARD_T_WTRL*ARD_TIM_W+:ARD_TIM_W];
  wire [15:0] t_rtw = csr_tim_act[ARD_T_RTW*ARD_TIM_W+:ARD_TIM_W];
  wire [15:0] t_wdlat = csr_tim_act[ARD_T_WDLAT*ARD_TIM_W+:ARD_TIM_W];

  // Form the window ends and turnaround loads beside the command decode
  wire        rfcab_set = (t_rfcab != 16'd0);
  wire        rfcpb_set = (t_rfcpb != 16'd0);
  wire        xsr_set = (t_xsr != 16'd0);
  wire [15:0] rfcab_end = t_rfcab - 16'd1;
  wire [15:0] rfcpb_end = t_rfcpb - 16'd1;
  wire [15:0] xsr_end = t_xsr - 16'd1;
  wire [15:0] turn_wr2 = t_wdlat + t_wtrl + 16'd1;
  wire [15:0] turn_wr4 = t_wdlat + t_wtrl + 16'd3;
  wire [15:0] turn_rd = t_rtw - 16'd1;

  // Stage 1: register every tap
  reg         s1_running_q;
  reg         s1_rq_empty_q;
  reg         s1_wq_empty_q;
  reg         s1_hit_q;
  reg         s1_was_empty_q;
  reg [  1:0] s1_cmd_valid_q;
  reg [  7:0] s1_cmd_code_q;
  reg [  1:0] s1_cmd_rank_q;
  reg [  1:0] s1_cmd_bl32_q;
  reg         s1_wr_valid_q;
  reg [ 15:0] s1_wr_mask_q;
  reg [  7:0] s1_waste_valid_q;
  reg [ 55:0] s1_waste_q;
  reg [  7:0] s1_rlat_valid_q;
  reg [127:0] s1_rlat_q;
  reg [  1:0] s1_ce_q;
  reg [  1:0] s1_ue_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_running_q     <= 1'b0;
      s1_rq_empty_q    <= 1'b1;
      s1_wq_empty_q    <= 1'b1;
      s1_hit_q         <= 1'b0;
      s1_was_empty_q   <= 1'b1;
      s1_cmd_valid_q   <= 2'd0;
      s1_wr_valid_q    <= 1'b0;
      s1_waste_valid_q <= 8'd0;
      s1_rlat_valid_q  <= 8'd0;
      s1_ce_q          <= 2'd0;
      s1_ue_q          <= 2'd0;
    end else begin
      s1_running_q     <= seq_running;
      s1_rq_empty_q    <= txq_rq_empty;
      s1_wq_empty_q    <= txq_wq_empty;
      s1_hit_q         <= sch_row_hit_any;
      s1_was_empty_q   <= s1_rq_empty_q && s1_wq_empty_q;
      s1_cmd_valid_q   <= phy_cmd_valid;
      s1_wr_valid_q    <= phy_wr_valid;
      s1_waste_valid_q <= axi_rd_waste_valid;
      s1_rlat_valid_q  <= axi_rlat_valid;
      s1_ce_q          <= dp_ecc_ce;
      s1_ue_q          <= dp_ecc_ue;
    end
  end

  always @(posedge clk) begin
    s1_cmd_code_q <= phy_cmd_code;
    s1_cmd_rank_q <= phy_cmd_rank;
    s1_cmd_bl32_q <= phy_cmd_bl32;
    s1_wr_mask_q  <= phy_wr_mask;
    s1_waste_q    <= axi_rd_waste;
    s1_rlat_q     <= axi_rlat;
  end

  // Decode the two command slots
  reg     [ 1:0] cmd_rd;
  reg     [ 1:0] cmd_wr;
  reg     [ 1:0] cmd_act;
  reg     [ 1:0] cmd_ref;
  reg     [ 3:0] cmd_sre;
  reg     [ 3:0] cmd_srx;
  reg     [ 3:0] rf_hit;
  reg     [31:0] rf_end;
  reg            col_bl32;
  reg            slot_hit;
  reg     [15:0] slot_end;
  integer        slot;
  integer        rank;

  always @(*) begin
    cmd_rd   = 2'd0;
    cmd_wr   = 2'd0;
    cmd_act  = 2'd0;
    cmd_ref  = 2'd0;
    cmd_sre  = 4'd0;
    cmd_srx  = 4'd0;
    rf_hit   = 4'd0;
    rf_end   = 32'd0;
    col_bl32 = 1'b0;
    for (slot = 0; slot < 2; slot = slot + 1) begin
      slot_hit = 1'b0;
      slot_end = 16'd0;
      if (s1_cmd_valid_q[slot]) begin
        case (s1_cmd_code_q[slot*4+:4])
          ARD_CMD_RD: begin
            cmd_rd[slot] = 1'b1;
            col_bl32 = s1_cmd_bl32_q[slot];
          end
          ARD_CMD_WR, ARD_CMD_MWR: begin
            cmd_wr[slot] = 1'b1;
            col_bl32 = s1_cmd_bl32_q[slot];
          end
          ARD_CMD_ACT: cmd_act[slot] = 1'b1;
          ARD_CMD_REFAB: begin
            cmd_ref[slot] = 1'b1;
            slot_hit = rfcab_set;
            slot_end = rfcab_end;
          end
          ARD_CMD_REFPB: begin
            cmd_ref[slot] = 1'b1;
            slot_hit = rfcpb_set;
            slot_end = rfcpb_end;
          end
          ARD_CMD_SRE: cmd_sre[slot*2+s1_cmd_rank_q[slot]] = 1'b1;
          ARD_CMD_SRX: begin
            cmd_srx[slot*2+s1_cmd_rank_q[slot]] = 1'b1;
            slot_hit = xsr_set;
            slot_end = xsr_end;
          end
          default: slot_hit = 1'b0;
        endcase
      end
      rf_hit[slot*2+s1_cmd_rank_q[slot]] = slot_hit;
      rf_end[slot*16+:16] = slot_end;
    end
  end

  // Busy cycles: the B cycles from each column command's issue, the data burst shifted back by
  // its read or write latency
  reg  [1:0] rd_left_q;
  reg  [1:0] wr_left_q;
  wire [1:0] col_left = col_bl32 ? 2'd3 : 2'd1;
  wire       busy_rd = (cmd_rd != 2'd0) || (rd_left_q != 2'd0);
  wire       busy_wr = (cmd_wr != 2'd0) || (wr_left_q != 2'd0);

  // Refresh windows per rank: from REFAB, REFPB or SRE to the end of RFCAB, RFCPB or SRX + XSR
  reg  [31:0] rf_left_q;
  reg  [ 1:0] sr_q;
  reg  [ 3:0] rf_take;
  wire        rf_busy = (rf_left_q[15:0] != 16'd0) || (rf_left_q[31:16] != 16'd0) || (sr_q != 2'd0) ||
      (cmd_ref != 2'd0) || (cmd_sre != 4'd0) || (cmd_srx != 4'd0);

  // Turnaround window after the last column command, while the other direction waits
  reg  [15:0] turn_left_q;
  reg         last_wr_q;
  wire        turn_busy = (turn_left_q != 16'd0) && (last_wr_q ? !s1_rq_empty_q : !s1_wq_empty_q);

  // Take the later window end of each rank. Both ends are compared with the count and with each
  // other in parallel, with slot 0 winning a tie, to keep a single compare on the path.
  wire end0_later = (rf_end[15:0] >= rf_end[31:16]);

  always @(*) begin
    for (rank = 0; rank < 2; rank = rank + 1) begin
      rf_take[rank*2] = rf_hit[rank] && (rf_end[15:0] >= rf_left_q[rank*16+:16]) &&
          (!rf_hit[2+rank] || end0_later);
      rf_take[rank*2+1] = rf_hit[2+rank] && (rf_end[31:16] >= rf_left_q[rank*16+:16]) &&
          (!rf_hit[rank] || !end0_later);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_left_q   <= 2'd0;
      wr_left_q   <= 2'd0;
      rf_left_q   <= 32'd0;
      sr_q        <= 2'd0;
      turn_left_q <= 16'd0;
      last_wr_q   <= 1'b0;
    end else begin
      if (cmd_rd != 2'd0) begin
        rd_left_q <= col_left;
      end else if (rd_left_q != 2'd0) begin
        rd_left_q <= rd_left_q - 2'd1;
      end
      if (cmd_wr != 2'd0) begin
        wr_left_q <= col_left;
      end else if (wr_left_q != 2'd0) begin
        wr_left_q <= wr_left_q - 2'd1;
      end

      for (rank = 0; rank < 2; rank = rank + 1) begin
        if (rf_take[rank*2]) begin
          rf_left_q[rank*16+:16] <= rf_end[15:0];
        end else if (rf_take[rank*2+1]) begin
          rf_left_q[rank*16+:16] <= rf_end[31:16];
        end else if (rf_left_q[rank*16+:16] != 16'd0) begin
          rf_left_q[rank*16+:16] <= rf_left_q[rank*16+:16] - 16'd1;
        end
        if (cmd_sre[rank] || cmd_sre[2+rank]) begin
          sr_q[rank] <= 1'b1;
        end else if (cmd_srx[rank] || cmd_srx[2+rank]) begin
          sr_q[rank] <= 1'b0;
        end
      end

      if (cmd_wr != 2'd0) begin
        turn_left_q <= col_bl32 ? turn_wr4 : turn_wr2;
        last_wr_q   <= 1'b1;
      end else if (cmd_rd != 2'd0) begin
        turn_left_q <= turn_rd;
        last_wr_q   <= 1'b0;
      end else if (turn_left_q != 16'd0) begin
        turn_left_q <= turn_left_q - 16'd1;
      end
    end
  end

  // Stage 2: one category per cycle, by the fixed priority
  reg [CAT_N-1:0] cat;
  reg [CAT_N-1:0] s2_cat_q;

  always @(*) begin
    cat = {CAT_N{1'b0}};
    if (busy_rd) begin
      cat[CAT_RD] = 1'b1;
    end else if (busy_wr) begin
      cat[CAT_WR] = 1'b1;
    end else if (!s1_running_q) begin
      cat[CAT_REF] = 1'b1;
    end else if (s1_rq_empty_q && s1_wq_empty_q) begin
      cat[CAT_NOREQ] = 1'b1;
    end else if (rf_busy) begin
      cat[CAT_REF] = 1'b1;
    end else if (turn_busy) begin
      cat[CAT_TURN] = 1'b1;
    end else if (!s1_hit_q && !s1_was_empty_q) begin
      // The row-hit tap lags the queue state by a cycle, so the first cycle after the queues
      // stop being empty counts as the pick pipeline
      cat[CAT_BANK] = 1'b1;
    end else begin
      cat[CAT_CMD] = 1'b1;
    end
  end

  // Masked write bytes of a beat and read bytes that reach no port, summed over the ports
  reg     [ 4:0] wr_waste;
  reg     [ 9:0] rd_waste;
  integer        idx;

  always @(*) begin
    wr_waste = 5'd0;
    for (idx = 0; idx < 16; idx = idx + 1) begin
      wr_waste = wr_waste + {4'd0, s1_wr_valid_q && s1_wr_mask_q[idx]};
    end
    rd_waste = 10'd0;
    for (idx = 0; idx < 8; idx = idx + 1) begin
      rd_waste = rd_waste + (s1_waste_valid_q[idx] ? {3'd0, s1_waste_q[idx*7+:7]} : 10'd0);
    end
  end

  // Real-time latency bounds, written by software
  reg [127:0] bound_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bound_q <= {8{16'hFFFF}};
    end else if (cnt_bound_wr) begin
      if (cnt_bound_strb[0]) begin
        bound_q[cnt_bound_idx*16+:8] <= cnt_bound_data[7:0];
      end
      if (cnt_bound_strb[1]) begin
        bound_q[cnt_bound_idx*16+8+:8] <= cnt_bound_data[15:8];
      end
    end
  end

  // Stage 2 registers
  reg [  4:0] s2_wr_waste_q;
  reg [  9:0] s2_rd_waste_q;
  reg         s2_bl32_q;
  reg [  1:0] s2_n_rd_q;
  reg [  1:0] s2_n_wr_q;
  reg [  1:0] s2_n_act_q;
  reg [  1:0] s2_n_ref_q;
  reg [  1:0] s2_n_ce_q;
  reg [  1:0] s2_n_ue_q;
  reg [  7:0] s2_rt_q;
  reg [  7:0] s2_late_q;
  reg [127:0] s2_lat_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_cat_q      <= {{(CAT_N - 1) {1'b0}}, 1'b1} << CAT_NOREQ;
      s2_wr_waste_q <= 5'd0;
      s2_rd_waste_q <= 10'd0;
      s2_bl32_q     <= 1'b0;
      s2_n_rd_q     <= 2'd0;
      s2_n_wr_q     <= 2'd0;
      s2_n_act_q    <= 2'd0;
      s2_n_ref_q    <= 2'd0;
      s2_n_ce_q     <= 2'd0;
      s2_n_ue_q     <= 2'd0;
      s2_rt_q       <= 8'd0;
      s2_late_q     <= 8'd0;
    end else begin
      s2_cat_q      <= cat;
      s2_wr_waste_q <= wr_waste;
      s2_rd_waste_q <= rd_waste;
      s2_bl32_q     <= csr_bl32;
      s2_n_rd_q     <= {1'b0, cmd_rd[0]} + {1'b0, cmd_rd[1]};
      s2_n_wr_q     <= {1'b0, cmd_wr[0]} + {1'b0, cmd_wr[1]};
      s2_n_act_q    <= {1'b0, cmd_act[0]} + {1'b0, cmd_act[1]};
      s2_n_ref_q    <= {1'b0, cmd_ref[0]} + {1'b0, cmd_ref[1]};
      s2_n_ce_q     <= {1'b0, s1_ce_q[0]} + {1'b0, s1_ce_q[1]};
      s2_n_ue_q     <= {1'b0, s1_ue_q[0]} + {1'b0, s1_ue_q[1]};
      for (idx = 0; idx < 8; idx = idx + 1) begin
        s2_rt_q[idx] <= s1_rlat_valid_q[idx] && (csr_qos_class[idx*2+:2] == ARD_CLASS_RT);
        s2_late_q[idx] <= s1_rlat_q[idx*16+:16] > bound_q[idx*16+:16];
      end
    end
  end

  always @(posedge clk) begin
    s2_lat_q <= s1_rlat_q;
  end

  // Stage 3: the counters, all stepped on the same edge so they cover the same cycles
  wire        cnt_run = !cnt_freeze;
  reg  [31:0] cnt_total_lo_q;
  reg  [31:0] cnt_total_hi_q;
  reg  [31:0] cnt_total_hi_snap_q;
  reg         cnt_total_lo_max_q;
  reg  [31:0] cnt_cat_q           [0:CAT_N-1];
  reg  [31:0] cnt_waste_q         [0:3];
  reg  [31:0] cnt_reads_q;
  reg  [31:0] cnt_writes_q;
  reg  [31:0] cnt_acts_q;
  reg  [31:0] cnt_refs_q;
  reg  [31:0] cnt_ce_q;
  reg  [31:0] cnt_ue_q;
  reg  [15:0] cnt_rt_max_q        [0:7];
  reg  [31:0] cnt_rt_late_q       [0:7];
  integer     cat_idx;

  // Total cycles. The upper word steps on the same edge as the lower word wraps, from a flag
  // kept one cycle ahead, so no 64-bit carry chain is needed.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_total_lo_q     <= 32'd0;
      cnt_total_hi_q     <= 32'd0;
      cnt_total_lo_max_q <= 1'b0;
    end else if (cnt_clear) begin
      cnt_total_lo_q     <= 32'd0;
      cnt_total_hi_q     <= 32'd0;
      cnt_total_lo_max_q <= 1'b0;
    end else if (cnt_run) begin
      cnt_total_lo_q     <= cnt_total_lo_q + 1'b1;
      cnt_total_lo_max_q <= (cnt_total_lo_q == 32'hFFFF_FFFE);
      if (cnt_total_lo_max_q) begin
        cnt_total_hi_q <= cnt_total_hi_q + 1'b1;
      end
    end
  end

  // Capture the upper word when the lower word is read
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_total_hi_snap_q <= 32'd0;
    end else if (cnt_lo_read) begin
      cnt_total_hi_snap_q <= cnt_total_hi_q;
    end
  end

  // Categories, bytes and events
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (cat_idx = 0; cat_idx < CAT_N; cat_idx = cat_idx + 1) begin
        cnt_cat_q[cat_idx] <= 32'd0;
      end
      for (cat_idx = 0; cat_idx < 4; cat_idx = cat_idx + 1) begin
        cnt_waste_q[cat_idx] <= 32'd0;
      end
      cnt_reads_q  <= 32'd0;
      cnt_writes_q <= 32'd0;
      cnt_acts_q   <= 32'd0;
      cnt_refs_q   <= 32'd0;
      cnt_ce_q     <= 32'd0;
      cnt_ue_q     <= 32'd0;
      for (cat_idx = 0; cat_idx < 8; cat_idx = cat_idx + 1) begin
        cnt_rt_max_q[cat_idx]  <= 16'd0;
        cnt_rt_late_q[cat_idx] <= 32'd0;
      end
    end else if (cnt_clear) begin
      for (cat_idx = 0; cat_idx < CAT_N; cat_idx = cat_idx + 1) begin
        cnt_cat_q[cat_idx] <= 32'd0;
      end
      for (cat_idx = 0; cat_idx < 4; cat_idx = cat_idx + 1) begin
        cnt_waste_q[cat_idx] <= 32'd0;
      end
      cnt_reads_q  <= 32'd0;
      cnt_writes_q <= 32'd0;
      cnt_acts_q   <= 32'd0;
      cnt_refs_q   <= 32'd0;
      cnt_ce_q     <= 32'd0;
      cnt_ue_q     <= 32'd0;
      for (cat_idx = 0; cat_idx < 8; cat_idx = cat_idx + 1) begin
        cnt_rt_max_q[cat_idx]  <= 16'd0;
        cnt_rt_late_q[cat_idx] <= 32'd0;
      end
    end else if (cnt_run) begin
      for (cat_idx = 0; cat_idx < CAT_N; cat_idx = cat_idx + 1) begin
        if (s2_cat_q[cat_idx]) begin
          cnt_cat_q[cat_idx] <= cnt_cat_q[cat_idx] + 32'd1;
        end
      end
      if (s2_bl32_q) begin
        cnt_waste_q[2] <= cnt_waste_q[2] + {27'd0, s2_wr_waste_q};
        cnt_waste_q[3] <= cnt_waste_q[3] + {22'd0, s2_rd_waste_q};
      end else begin
        cnt_waste_q[0] <= cnt_waste_q[0] + {27'd0, s2_wr_waste_q};
        cnt_waste_q[1] <= cnt_waste_q[1] + {22'd0, s2_rd_waste_q};
      end
      cnt_reads_q  <= cnt_reads_q + {30'd0, s2_n_rd_q};
      cnt_writes_q <= cnt_writes_q + {30'd0, s2_n_wr_q};
      cnt_acts_q   <= cnt_acts_q + {30'd0, s2_n_act_q};
      cnt_refs_q   <= cnt_refs_q + {30'd0, s2_n_ref_q};
      cnt_ce_q     <= cnt_ce_q + {30'd0, s2_n_ce_q};
      cnt_ue_q     <= cnt_ue_q + {30'd0, s2_n_ue_q};
      for (cat_idx = 0; cat_idx < 8; cat_idx = cat_idx + 1) begin
        if (s2_rt_q[cat_idx] && (s2_lat_q[cat_idx*16+:16] > cnt_rt_max_q[cat_idx])) begin
          cnt_rt_max_q[cat_idx] <= s2_lat_q[cat_idx*16+:16];
        end
        if (s2_rt_q[cat_idx] && s2_late_q[cat_idx]) begin
          cnt_rt_late_q[cat_idx] <= cnt_rt_late_q[cat_idx] + 32'd1;
        end
      end
    end
  end

  // Register words, by word index within the two counter groups
  always @(*) begin
    cnt_rd_data = 32'd0;
    if (cnt_rd_grp) begin
      if (cnt_rd_word[4:3] == 2'd0) begin
        cnt_rd_data = cnt_rt_late_q[cnt_rd_word[2:0]];
      end else if (cnt_rd_word[4:3] == 2'd1) begin
        cnt_rd_data = {16'd0, bound_q[cnt_rd_word[2:0]*16+:16]};
      end
    end else begin
      case (cnt_rd_word)
        5'd1: cnt_rd_data = cnt_total_lo_q;
        5'd2: cnt_rd_data = cnt_total_hi_snap_q;
        5'd3: cnt_rd_data = cnt_cat_q[CAT_RD];
        5'd4: cnt_rd_data = cnt_cat_q[CAT_WR];
        5'd5: cnt_rd_data = cnt_cat_q[CAT_REF];
        5'd6: cnt_rd_data = cnt_cat_q[CAT_TURN];
        5'd7: cnt_rd_data = cnt_cat_q[CAT_BANK];
        5'd8: cnt_rd_data = cnt_cat_q[CAT_CMD];
        5'd9: cnt_rd_data = cnt_cat_q[CAT_NOREQ];
        5'd10: cnt_rd_data = cnt_waste_q[0];
        5'd11: cnt_rd_data = cnt_waste_q[1];
        5'd12: cnt_rd_data = cnt_waste_q[2];
        5'd13: cnt_rd_data = cnt_waste_q[3];
        5'd14: cnt_rd_data = cnt_reads_q;
        5'd15: cnt_rd_data = cnt_writes_q;
        5'd16, 5'd17, 5'd18, 5'd19, 5'd20, 5'd21, 5'd22, 5'd23: begin
          cnt_rd_data = {16'd0, cnt_rt_max_q[cnt_rd_word[2:0]]};
        end
        5'd24: cnt_rd_data = cnt_acts_q;
        5'd25: cnt_rd_data = cnt_refs_q;
        5'd26: cnt_rd_data = cnt_ce_q;
        5'd27: cnt_rd_data = cnt_ue_q;
        default: cnt_rd_data = 32'd0;
      endcase
    end
  end

endmodule
