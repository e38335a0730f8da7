// AXI port checkers

module ard_axi_sva (
    input             clk,
    input             rst_n,
    input             csr_bl32,
    input [      7:0] s_awready,
    input [      7:0] s_wready,
    input [      7:0] s_arready,
    input [      7:0] s_wvalid,
    input [      7:0] s_bvalid,
    input [      7:0] s_bready,
    input [  8*8-1:0] s_bid,
    input [  8*2-1:0] s_bresp,
    input [      7:0] s_rvalid,
    input [      7:0] s_rready,
    input [  8*8-1:0] s_rid,
    input [8*128-1:0] s_rdata,
    input [  8*2-1:0] s_rresp,
    input [      7:0] s_rlast,
    input [      7:0] axi_rd_valid,
    input [      7:0] qos_rd_ready,
    input [ 8*33-1:0] axi_rd_addr,
    input [  8*7-1:0] axi_rd_rbl,
    input [      7:0] axi_wr_valid,
    input [      7:0] qos_wr_ready,
    input [ 8*33-1:0] axi_wr_addr,
    input [  8*7-1:0] axi_wr_wbl,
    input [ 8*64-1:0] axi_wr_mask,
    input             txq_mrg_valid,
    input             txq_fwd_valid,
    input             axi_merge_done,
    input             axi_fwd_done
);

  // No port accepts a transfer in reset
  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> (s_awready == 8'd0) && (s_wready == 8'd0) && (s_arready == 8'd0));

  genvar port;
  generate
    for (port = 0; port < 8; port = port + 1) begin : g_port
      a_b_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
        s_bvalid[port] && !s_bready[port] |=> s_bvalid[port] && $stable(
          s_bid[port*8+:8]
      ) && $stable(
          s_bresp[port*2+:2]
      ));

      a_r_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
        s_rvalid[port] && !s_rready[port] |=> s_rvalid[port] && $stable(
          s_rid[port*8+:8]
      ) && $stable(
          s_rdata[port*128+:128]
      ) && $stable(
          s_rresp[port*2+:2]
      ) && $stable(
          s_rlast[port]
      ));

      a_rd_req_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
        axi_rd_valid[port] && !qos_rd_ready[port] |=> axi_rd_valid[port] &&
          $stable(
          axi_rd_addr[port*33+:33]
      ) && $stable(
          axi_rd_rbl[port*7+:7]
      ));

      a_wr_req_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
        axi_wr_valid[port] && !qos_wr_ready[port] |=> axi_wr_valid[port] &&
          $stable(
          axi_wr_addr[port*33+:33]
      ) && $stable(
          axi_wr_wbl[port*7+:7]
      ) && $stable(
          axi_wr_mask[port*64+:64]
      ));

      a_rd_req_aligned :
      assert property (@(posedge clk) disable iff (!rst_n)
        axi_rd_valid[port] |-> (axi_rd_addr[port*33+:5] == 5'd0) && (!csr_bl32 || !axi_rd_addr[port*33+5]));

      a_wr_req_aligned :
      assert property (@(posedge clk) disable iff (!rst_n)
        axi_wr_valid[port] |-> (axi_wr_addr[port*33+:5] == 5'd0) && (!csr_bl32 || !axi_wr_addr[port*33+5]));

      a_wr_mask_in_access :
      assert property (@(posedge clk) disable iff (!rst_n)
        axi_wr_valid[port] && !csr_bl32 |-> (axi_wr_mask[port*64+32+:32] == 32'd0));

      a_rd_ready_valid :
      assert property (@(posedge clk) disable iff (!rst_n) qos_rd_ready[port] |-> axi_rd_valid[port]);

      a_wr_ready_valid :
      assert property (@(posedge clk) disable iff (!rst_n) qos_wr_ready[port] |-> axi_wr_valid[port]);
    end
  endgenerate

  // One copy of each kind in flight
  logic merge_busy_q;
  logic fwd_busy_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_busy_q <= 1'b0;
      fwd_busy_q   <= 1'b0;
    end else begin
      if (txq_mrg_valid) merge_busy_q <= 1'b1;
      else if (axi_merge_done) merge_busy_q <= 1'b0;
      if (txq_fwd_valid) fwd_busy_q <= 1'b1;
      else if (axi_fwd_done) fwd_busy_q <= 1'b0;
    end
  end

  a_merge_one :
  assert property (@(posedge clk) disable iff (!rst_n) txq_mrg_valid |-> !merge_busy_q || axi_merge_done);

  a_merge_done :
  assert property (@(posedge clk) disable iff (!rst_n) axi_merge_done |-> merge_busy_q);

  a_fwd_one :
  assert property (@(posedge clk) disable iff (!rst_n) txq_fwd_valid |-> !fwd_busy_q || axi_fwd_done);

  a_fwd_done :
  assert property (@(posedge clk) disable iff (!rst_n) axi_fwd_done |-> fwd_busy_q);

endmodule

// Write buffer port checker
module ard_axi_wbuf_sva (
    input       clk,
    input       rst_n,
    input       csr_bl32,
    input       dp_wb_wr_valid,
    input [1:0] dp_wb_wr_beat,
    input [3:0] wb_want,
    input [3:0] wb_found,
    input [3:0] wb_taken,
    input       rm_valid_q,
    input [1:0] rm_beat_q,
    input       mg_wr_valid_q,
    input [1:0] mg_wr_beat_q
);

  // Read-modify-write beats come from a burst, so one slice is never offered twice in a row
  a_rmw_beat_moves :
  assert property (@(posedge clk) disable iff (!rst_n)
    dp_wb_wr_valid && $past(dp_wb_wr_valid) |-> dp_wb_wr_beat != $past(dp_wb_wr_beat));

  a_rmw_beat_in_line :
  assert property (@(posedge clk) disable iff (!rst_n) dp_wb_wr_valid && !csr_bl32 |-> !dp_wb_wr_beat[1]);

  // A read-modify-write beat and a merge write never meet on one slice
  a_rmw_merge_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(rm_valid_q && mg_wr_valid_q && (rm_beat_q == mg_wr_beat_q)));

  genvar slice;
  generate
    for (slice = 0; slice < 4; slice = slice + 1) begin : g_slice
      // A slice that some W beat wants is given to the W stream within three cycles
      a_w_not_starved :
      assert property (@(posedge clk) disable iff (!rst_n)
        wb_want[slice] && wb_taken[slice] ##1 wb_want[slice] && wb_taken[slice] ##1
          wb_want[slice] && wb_taken[slice] |=> !wb_want[slice] || wb_found[slice]);

      a_w_grant_free :
      assert property (@(posedge clk) disable iff (!rst_n) wb_found[slice] |-> !wb_taken[slice]);
    end
  endgenerate

endmodule

bind ard_axi_wbuf ard_axi_wbuf_sva u_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .csr_bl32      (csr_bl32),
    .dp_wb_wr_valid(dp_wb_wr_valid),
    .dp_wb_wr_beat (dp_wb_wr_beat),
    .wb_want       (wb_want),
    .wb_found      (wb_found),
    .wb_taken      (wb_taken),
    .rm_valid_q    (rm_valid_q),
    .rm_beat_q     (rm_beat_q),
    .mg_wr_valid_q (mg_wr_valid_q),
    .mg_wr_beat_q  (mg_wr_beat_q)
);

// Read port checker
module ard_axi_rport_sva (
    input          clk,
    input          rst_n,
    input          rs_info_push,
    input          rs_info_full,
    input  [  1:0] sl_tail,
    input  [  3:0] sl_live_q,
    input  [ 15:0] sl_older_q,
    input          ld,
    input  [  1:0] ld_slot,
    input          re_active_q,
    input          re_started_q,
    input          re_end,
    input  [  1:0] re_slot_q,
    input  [  3:0] sl_cur_q,
    input  [  3:0] sl_open_q,
    input  [  3:0] sl_wait_q,
    input  [ 15:0] sl_same_q,
    input  [  3:0] sl_split_q,
    input  [  3:0] sl_done_q,
    input  [247:0] sl_info_q,
    input          s_rvalid,
    input          s_rready,
    input  [  7:0] s_rid,
    input          s_rlast
);

  // Shadow of the unfinished bursts, each with its AR sequence number
  logic [3:0] open_q;
  int unsigned seq_q[4];
  int unsigned seq_next_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q     <= 4'd0;
      seq_next_q <= 0;
    end else begin
      if (re_end) open_q[re_slot_q] <= 1'b0;
      if (rs_info_push) begin
        open_q[sl_tail] <= 1'b1;
        seq_q[sl_tail]  <= seq_next_q;
        seq_next_q      <= seq_next_q + 1;
      end
    end
  end

  a_slot_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) rs_info_push |-> !rs_info_full);

  // A new burst takes a free slot, and the table is full only with four unfinished bursts or a
  // burst that finished in the previous cycle
  a_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) rs_info_push |-> !open_q[sl_tail]);
  a_slot_full_open :
  assert property (@(posedge clk) disable iff (!rst_n) rs_info_full == ((open_q | sl_done_q) == 4'hf));

  // The live bits and the age matrix match the shadow
  function automatic logic ages_ok(input logic [3:0] open, input int unsigned seq[4],
                                   input logic [3:0] live, input logic [3:0] done,
                                   input logic [15:0] older);
    logic ok = ((live & ~done) == open) && ((done & ~live) == 4'd0);
    for (int i = 0; i < 4; i++) begin
      for (int k = 0; k < 4; k++) begin
        if (open[i] && open[k] && (older[i*4+k] != (seq[k] < seq[i]))) ok = 1'b0;
      end
    end
    return ok;
  endfunction

  a_slot_ages :
  assert property (@(posedge clk) disable iff (!rst_n) ages_ok(open_q, seq_q, sl_live_q, sl_done_q, sl_older_q));

  // A burst that has sent a beat is finished before another one starts
  a_no_switch_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) ld && re_active_q && re_started_q |-> re_end);

  // The slot started is unfinished, no older unfinished slot has its ID, and every older slot is
  // fully split unless it is the oldest unfinished one. A burst ending this cycle counts as finished.
  function automatic logic start_ok(input logic [1:0] slot, input logic [3:0] open,
                                    input int unsigned seq[4], input logic [3:0] split,
                                    input logic [247:0] info, input logic ending,
                                    input logic [1:0] ending_slot);
    logic ok = open[slot] && !(ending && slot == ending_slot);
    logic older_open = 1'b0;
    for (int k = 0; k < 4; k++) begin
      if (open[k] && seq[k] < seq[slot] && !(ending && 2'(k) == ending_slot)) begin
        if (info[k*62+38+:8] == info[slot*62+38+:8]) ok = 1'b0;
        older_open = 1'b1;
      end
    end
    if (older_open && !split[slot]) ok = 1'b0;
    return ok;
  endfunction

  a_start_order :
  assert property (@(posedge clk) disable iff (!rst_n) ld |-> start_ok(
      ld_slot, open_q, seq_q, sl_split_q, sl_info_q, re_end, re_slot_q
  ));

  // The kept open and waiting flags match the live, finished and running slots
  a_open_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      sl_open_q == (sl_live_q & ~sl_done_q) && sl_wait_q == (sl_live_q & ~sl_done_q & ~sl_cur_q));

  // The one-hot running slot follows the encoded one
  a_cur_onehot :
  assert property (@(posedge clk) disable iff (!rst_n)
      sl_cur_q == (re_active_q ? (4'd1 << re_slot_q) : 4'd0));

  // The same-ID matrix matches the IDs of every pair of live slots
  function automatic logic same_ok(input logic [3:0] live, input logic [247:0] info,
                                   input logic [15:0] same);
    logic ok = 1'b1;
    for (int i = 0; i < 4; i++) begin
      for (int k = 0; k < 4; k++) begin
        if (i != k && live[i] && live[k] &&
            (same[i*4+k] != (info[i*62+38+:8] == info[k*62+38+:8]))) ok = 1'b0;
      end
    end
    return ok;
  endfunction

  a_same_ids :
  assert property (@(posedge clk) disable iff (!rst_n) same_ok(sl_live_q, sl_info_q, sl_same_q));

  // R bursts never interleave
  logic       r_open_q;
  logic [7:0] r_id_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_open_q <= 1'b0;
    end else if (s_rvalid && s_rready) begin
      r_open_q <= !s_rlast;
      r_id_q   <= s_rid;
    end
  end

  a_r_no_interleave :
  assert property (@(posedge clk) disable iff (!rst_n) s_rvalid && r_open_q |-> s_rid == r_id_q);

endmodule

bind ard_axi_rport ard_axi_rport_sva u_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .rs_info_push(rs_info_push),
    .rs_info_full(rs_info_full),
    .sl_tail     (sl_tail),
    .sl_live_q   (sl_live_q),
    .sl_older_q  (sl_older_q),
    .ld          (ld),
    .ld_slot     (ld_slot),
    .re_active_q (re_active_q),
    .re_started_q(re_started_q),
    .re_end      (re_end),
    .re_slot_q   (re_slot_q),
    .sl_cur_q    (sl_cur_q),
    .sl_open_q   (sl_open_q),
    .sl_wait_q   (sl_wait_q),
    .sl_same_q   (sl_same_q),
    .sl_split_q  (sl_split_q),
    .sl_done_q   (sl_done_q),
    .sl_info_q   (sl_info_q),
    .s_rvalid    (s_rvalid),
    .s_rready    (s_rready),
    .s_rid       (s_rid),
    .s_rlast     (s_rlast)
);

// Read port line ring checker
module ard_axi_rring_sva (
    input        clk,
    input        rst_n,
    input        rs_line_push,
    input        rs_line_full,
    input [ 5:0] rg_fill,
    input [31:0] rg_held_q,
    input [ 4:0] rg_alloc
);

  a_ring_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) rs_line_push |-> !rs_line_full);

  a_ring_push_free :
  assert property (@(posedge clk) disable iff (!rst_n) rs_line_push |-> !rg_held_q[rg_alloc]);

  // The kept fill count and full flag match the held positions
  a_ring_fill_count :
  assert property (@(posedge clk) disable iff (!rst_n) rg_fill == 6'($countones(rg_held_q)));
  a_ring_full_flag :
  assert property (@(posedge clk) disable iff (!rst_n) rs_line_full == (rg_fill == 6'd32));

endmodule

bind ard_axi_rring ard_axi_rring_sva u_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .rs_line_push(rs_line_push),
    .rs_line_full(rs_line_full),
    .rg_fill     (rg_fill_q),
    .rg_held_q   (rg_held_q),
    .rg_alloc    (rg_alloc)
);

// Read split checker
module ard_axi_rsplit_sva (
    input        clk,
    input        rst_n,
    input        sp_active_q,
    input        sp_final_q,
    input        sp_wrap_q,
    input [ 4:0] sp_left_q,
    input [11:0] sp_acc_q,
    input [11:0] sp_last_q
);

  // The kept final flag matches the split's last access
  a_split_final :
  assert property (@(posedge clk) disable iff (!rst_n)
      sp_active_q |-> sp_final_q == (sp_wrap_q ? (sp_left_q == 5'd0) : (sp_acc_q == sp_last_q)));

endmodule

bind ard_axi_rsplit ard_axi_rsplit_sva u_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .sp_active_q(sp_active_q),
    .sp_final_q (sp_final_q),
    .sp_wrap_q  (sp_wrap_q),
    .sp_left_q  (sp_left_q),
    .sp_acc_q   (sp_acc_q),
    .sp_last_q  (sp_last_q)
);

// Port FIFO checker
module ard_axi_fifo_sva (
    input clk,
    input rst_n,
    input push,
    input full
);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !(push && full));

endmodule

// Free list checker
module ard_axi_alloc_sva #(
    parameter NLINE  = 128,
    parameter LINE_W = 7
) (
    input              clk,
    input              rst_n,
    input [ NLINE-1:0] alloc_free_map_q,
    input [  LINE_W:0] alloc_free_cnt_q,
    input [ NLINE-1:0] free_set,
    input              alloc_valid,
    input [LINE_W-1:0] alloc_line,
    input [  LINE_W:0] alloc_reserve
);

  a_no_double_free :
  assert property (@(posedge clk) disable iff (!rst_n) (free_set & alloc_free_map_q) == '0);

  a_count_matches :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      alloc_free_map_q
  ) == alloc_free_cnt_q);

  // Free lines always cover what ports below their quota are owed
  a_quota_covered :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_free_cnt_q >= alloc_reserve);

  a_alloc_free_line :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> alloc_free_map_q[alloc_line]);

endmodule

// Return buffer checker
module ard_axi_rbuf_sva (
    input           clk,
    input           rst_n,
    input           csr_bl32,
    input [    7:0] rp_free_valid,
    input [8*7-1:0] rp_free_line,
    input [    7:0] rp_rb_valid,
    input [8*7-1:0] rp_rb_line,
    input [  511:0] rb_valid_q
);

  genvar port;
  genvar other;
  generate
    for (port = 0; port < 8; port = port + 1) begin : g_port
      // A line returns to the free list only with all its beats written
      a_free_complete :
      assert property (@(posedge clk) disable iff (!rst_n) rp_free_valid[port] |-> rb_valid_q[{
        rp_free_line[port*7+:7], (csr_bl32?2'd3 : 2'd1)
      }]);

      // and never while a read of it waits for its slice
      for (other = 0; other < 8; other = other + 1) begin : g_other
        a_free_not_read :
        assert property (@(posedge clk) disable iff (!rst_n)
          !(rp_free_valid[port] && rp_rb_valid[other] &&
            (rp_free_line[port*7+:7] == rp_rb_line[other*7+:7])));
      end
    end
  endgenerate

endmodule

bind ard_axi_rbuf ard_axi_rbuf_sva u_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .csr_bl32     (csr_bl32),
    .rp_free_valid(rp_free_valid),
    .rp_free_line (rp_free_line),
    .rp_rb_valid  (rp_rb_valid),
    .rp_rb_line   (rp_rb_line),
    .rb_valid_q   (rb_valid_q)
);

bind ard_axi ard_axi_sva u_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .csr_bl32      (csr_bl32),
    .s_awready     (s_awready),
    .s_wready      (s_wready),
    .s_arready     (s_arready),
    .s_wvalid      (s_wvalid),
    .s_bvalid      (s_bvalid),
    .s_bready      (s_bready),
    .s_bid         (s_bid),
    .s_bresp       (s_bresp),
    .s_rvalid      (s_rvalid),
    .s_rready      (s_rready),
    .s_rid         (s_rid),
    .s_rdata       (s_rdata),
    .s_rresp       (s_rresp),
    .s_rlast       (s_rlast),
    .axi_rd_valid  (axi_rd_valid),
    .qos_rd_ready  (qos_rd_ready),
    .axi_rd_addr   (axi_rd_addr),
    .axi_rd_rbl    (axi_rd_rbl),
    .axi_wr_valid  (axi_wr_valid),
    .qos_wr_ready  (qos_wr_ready),
    .axi_wr_addr   (axi_wr_addr),
    .axi_wr_wbl    (axi_wr_wbl),
    .axi_wr_mask   (axi_wr_mask),
    .txq_mrg_valid (txq_mrg_valid),
    .txq_fwd_valid (txq_fwd_valid),
    .axi_merge_done(axi_merge_done),
    .axi_fwd_done  (axi_fwd_done)
);

bind ard_axi_fifo ard_axi_fifo_sva u_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .push (push),
    .full (full)
);

// Port FIFO order checker: the head is the oldest accepted entry, against a queue model
module ard_axi_fifo_order_sva #(
    parameter WIDTH = 8
) (
    input             clk,
    input             rst_n,
    input             push,
    input [WIDTH-1:0] push_data,
    input             pop,
    input             head_valid,
    input [WIDTH-1:0] head_data,
    input             full
);

  logic [WIDTH-1:0] model_q[$];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_q.delete();
    end else begin
      a_fifo_valid :
      assert (head_valid == (model_q.size() != 0));
      if (head_valid && model_q.size() != 0) begin
        a_fifo_head :
        assert (head_data == model_q[0]);
      end
      if (pop && head_valid && model_q.size() != 0) begin
        void'(model_q.pop_front());
      end
      if (push && !full) begin
        model_q.push_back(push_data);
      end
    end
  end

endmodule

bind ard_axi_fifo ard_axi_fifo_order_sva #(
    .WIDTH(WIDTH)
) u_order_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .push      (push),
    .push_data (push_data),
    .pop       (pop),
    .head_valid(head_valid),
    .head_data (head_data),
    .full      (full)
);

bind ard_axi_ring ard_axi_fifo_sva u_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .push (push),
    .full (full)
);

bind ard_axi_alloc ard_axi_alloc_sva #(
    .NLINE (NLINE),
    .LINE_W(LINE_W)
) u_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .alloc_free_map_q(alloc_free_map_q),
    .alloc_free_cnt_q(alloc_free_cnt_q),
    .free_set        (free_set),
    .alloc_valid     (alloc_valid),
    .alloc_line      (alloc_line),
    .alloc_reserve   (alloc_reserve)
);
