// AXI write port: AW and W intake, write accesses, B

module ard_axi_wport (
    input          clk,
    input          rst_n,
    input          seq_running,
    input  [ 33:0] map_data_limit,
    input          csr_bl32,
    input          s_awvalid,
    output         s_awready,
    input  [  7:0] s_awid,
    input  [ 32:0] s_awaddr,
    input  [  7:0] s_awlen,
    input  [  2:0] s_awsize,
    input  [  1:0] s_awburst,
    input          s_wvalid,
    output         s_wready,
    input  [127:0] s_wdata,
    input  [ 15:0] s_wstrb,
    input          s_wlast,
    output         s_bvalid,
    input          s_bready,
    output [  7:0] s_bid,
    output [  1:0] s_bresp,
    output         axi_wr_valid,
    input          qos_wr_ready,
    output [ 32:0] axi_wr_addr,
    output [  6:0] axi_wr_wbl,
    output [ 63:0] axi_wr_mask,
    input          txq_wr_vis,
    output         wp_alloc_req,
    input          wp_alloc_valid,
    input  [  6:0] wp_alloc_line,
    output         wp_wb_valid,
    output [  1:0] wp_wb_beat,
    output [  6:0] wp_wb_line,
    output [127:0] wp_wb_data,
    output [ 15:0] wp_wb_strb,
    input          wp_wb_gnt
);

  // Only part of the shared set is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "ard_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam AW_W = 79;
  localparam WF_W = 145;
  localparam RQ_W = 104;
  localparam BQ_W = 18;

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

  // Shift the burst length on the way into the AW FIFO, so that the check at the FIFO head
  // starts from the add
  wire [11:0] push_low_mask;
  wire [12:0] push_len;

  ard_axi_span u_aw_span (
      .burst_len    (s_awlen),
      .burst_size   (s_awsize),
      .span_low_mask(push_low_mask),
      .span_len     (push_len)
  );

  // AW FIFO
  wire            aw_valid;
  wire [AW_W-1:0] aw_head;
  wire            aw_full;
  wire            aw_pop;

  ard_axi_fifo #(
      .WIDTH(AW_W),
      .DEPTH(4),
      .CNT_W(3)
  ) u_aw_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (s_awvalid && s_awready),
      .push_data ({push_len, push_low_mask, s_awid, s_awaddr, s_awlen, s_awsize, s_awburst}),
      .pop       (aw_pop),
      .head_valid(aw_valid),
      .head_data (aw_head),
      .full      (aw_full)
  );

  wire [ 7:0] aw_id = aw_head[53:46];
  wire [32:0] aw_addr = aw_head[45:13];
  wire [ 7:0] aw_len = aw_head[12:5];
  wire [ 2:0] aw_size = aw_head[4:2];
  wire [ 1:0] aw_burst = aw_head[1:0];
  wire [12:0] aw_len_bytes = aw_head[78:66];
  wire [11:0] aw_low_mask = aw_head[65:54];

  // Check the burst at the FIFO head. The write port needs no last byte of its own, because each
  // beat steps its address.
  wire [ 1:0] aw_resp;
  wire        aw_wrap;
  wire [11:0] aw_wmask;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [12:0] aw_last_lo;
  /* verilator lint_on UNUSEDSIGNAL */

  ard_axi_burst_chk u_aw_chk (
      .burst_addr    (aw_addr),
      .burst_len     (aw_len),
      .burst_size    (aw_size),
      .burst_type    (aw_burst),
      .map_data_limit(map_data_limit),
      .span_low_mask (aw_low_mask),
      .span_len      (aw_len_bytes),
      .burst_resp    (aw_resp),
      .burst_wrap    (aw_wrap),
      .burst_wmask   (aw_wmask),
      .burst_last_lo (aw_last_lo)
  );

  // W FIFO
  wire            wf_valid;
  // Beats are counted from AWLEN, so WLAST is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WF_W-1:0] wf_head;
  /* verilator lint_on UNUSEDSIGNAL */
  wire            wf_full;
  wire            wf_pop;

  ard_axi_fifo #(
      .WIDTH(WF_W),
      .DEPTH(2),
      .CNT_W(2)
  ) u_w_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (s_wvalid && s_wready),
      .push_data ({s_wlast, s_wstrb, s_wdata}),
      .pop       (wf_pop),
      .head_valid(wf_valid),
      .head_data (wf_head),
      .full      (wf_full)
  );

  wire [127:0] wf_data = wf_head[127:0];
  wire [ 15:0] wf_strb = wf_head[143:128];

  // Burst in progress
  reg          wb_active_q;
  reg  [  7:0] wb_id_q;
  reg  [ 20:0] wb_hi_q;
  reg  [ 11:0] wb_addr_q;
  reg  [ 11:0] wb_next_q;
  reg  [  2:0] wb_size_q;
  reg          wb_wrap_q;
  reg  [ 11:0] wb_wmask_q;
  reg  [  7:0] wb_left_q;
  reg  [  1:0] wb_resp_q;
  reg  [  7:0] wb_nacc_q;

  // Open access. Its mask is cleared as the access closes, so the mask of a new access needs no
  // select on the open flag.
  reg          acc_open_q;
  reg  [  6:0] acc_line_q;
  reg  [ 63:0] acc_mask_q;

  // Spare lines
  wire         spare_valid;
  wire [  6:0] spare_line;
  wire         spare_full;
  wire         spare_pop;

  ard_axi_fifo #(
      .WIDTH(7),
      .DEPTH(2),
      .CNT_W(2)
  ) u_spare_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (wp_alloc_valid),
      .push_data (wp_alloc_line),
      .pop       (spare_pop),
      .head_valid(spare_valid),
      .head_data (spare_line),
      .full      (spare_full)
  );

  assign wp_alloc_req = seq_running && !spare_full;

  // Access requests toward the arbiter
  wire            rq_valid;
  wire [RQ_W-1:0] rq_head;
  wire            rq_full;
  wire            rq_push;
  wire [RQ_W-1:0] rq_data;

  ard_axi_fifo #(
      .WIDTH(RQ_W),
      .DEPTH(2),
      .CNT_W(2)
  ) u_rq_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (rq_push),
      .push_data (rq_data),
      .pop       (qos_wr_ready),
      .head_valid(rq_valid),
      .head_data (rq_head),
      .full      (rq_full)
  );

  assign axi_wr_valid = rq_valid;
  assign axi_wr_addr  = rq_head[103:71];
  assign axi_wr_wbl   = rq_head[70:64];
  assign axi_wr_mask  = rq_head[63:0];

  // Completed bursts waiting for visibility
  wire               bq_valid;
  wire    [BQ_W-1:0] bq_head;
  wire               bq_full;
  wire               bq_push;
  wire               bq_pop;

  // Beat position and lanes. The last-beat and new-access flags are kept in registers beside the
  // fields they compare, to keep the compares off the write buffer request.
  reg                beat_last_q;
  reg                beat_new32_q;
  reg                beat_new64_q;
  wire    [     1:0] beat_slice = csr_bl32 ? wb_addr_q[5:4] : {1'b0, wb_addr_q[4]};
  wire               beat_new_acc = csr_bl32 ? beat_new32_q : beat_new64_q;
  wire               beat_last = beat_last_q;
  wire               beat_close = beat_last || beat_new_acc;
  reg                beat_err_q;
  wire    [     4:0] beat_inc = 5'd1 << wb_size_q;
  wire    [     4:0] beat_lane_hi = {1'b0, wb_addr_q[3:0] & ~(beat_inc[3:0] - 4'd1)} + beat_inc;
  reg     [    15:0] beat_strb;
  integer            lane;

  always @(*) begin
    for (lane = 0; lane < 16; lane = lane + 1) begin
      beat_strb[lane] = wf_strb[lane] && (lane[4:0] >= {1'b0, wb_addr_q[3:0]}) &&
          (lane[4:0] < beat_lane_hi);
    end
  end

  wire [63:0] beat_mask = {48'd0, beat_strb} << {beat_slice, 4'd0};
  wire [63:0] beat_acc_mask = acc_mask_q | beat_mask;
  wire [6:0] beat_line = acc_open_q ? acc_line_q : spare_line;
  wire beat_ok = wb_active_q && wf_valid && seq_running && (!beat_last || !bq_full);
  wire beat_wb_req = beat_ok && !beat_err_q && (acc_open_q || spare_valid) &&
      (!beat_close || !rq_full);
  wire beat_go = (beat_ok && beat_err_q) || (beat_wb_req && wp_wb_gnt);

  assign wp_wb_valid = beat_wb_req;
  assign wp_wb_beat = beat_slice;
  assign wp_wb_line = beat_line;
  assign wp_wb_data = wf_data;
  assign wp_wb_strb = beat_strb;

  assign wf_pop = beat_go;
  assign spare_pop = beat_go && !beat_err_q && !acc_open_q;
  assign rq_push = beat_go && !beat_err_q && beat_close;
  assign rq_data = {
    wb_hi_q,
    (csr_bl32 ? {wb_addr_q[11:6], 6'd0} : {wb_addr_q[11:5], 5'd0}),
    beat_line,
    beat_acc_mask
  };
  assign bq_push = beat_go && beat_last;

  // Load the next burst, also in the cycle the previous one ends
  assign aw_pop = aw_valid && seq_running && (!wb_active_q || (beat_go && beat_last));

  // Step the burst address and the flags of the next beat
  wire [11:0] aw_next = step_addr(aw_addr[11:0], aw_size, aw_wrap, aw_wmask);
  wire [11:0] wb_step = step_addr(wb_next_q, wb_size_q, wb_wrap_q, wb_wmask_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_last_q  <= 1'b0;
      beat_new32_q <= 1'b0;
      beat_new64_q <= 1'b0;
    end else if (aw_pop) begin
      beat_last_q  <= (aw_len == 8'd0);
      beat_new32_q <= (aw_addr[11:6] != aw_next[11:6]);
      beat_new64_q <= (aw_addr[11:5] != aw_next[11:5]);
    end else if (beat_go) begin
      beat_last_q  <= (wb_left_q == 8'd1);
      beat_new32_q <= (wb_next_q[11:6] != wb_step[11:6]);
      beat_new64_q <= (wb_next_q[11:5] != wb_step[11:5]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_active_q <= 1'b0;
      wb_nacc_q   <= 8'd0;
      acc_open_q  <= 1'b0;
      acc_mask_q  <= 64'd0;
    end else begin
      if (aw_pop) begin
        wb_active_q <= 1'b1;
        wb_nacc_q   <= 8'd0;
      end else if (beat_go) begin
        if (beat_last) begin
          wb_active_q <= 1'b0;
        end
        if (beat_close && !beat_err_q) begin
          wb_nacc_q <= wb_nacc_q + 8'd1;
        end
      end
      if (beat_go && !beat_err_q) begin
        acc_open_q <= !beat_close;
        acc_mask_q <= beat_close ? 64'd0 : beat_acc_mask;
      end
    end
  end

  // Burst and access fields
  always @(posedge clk) begin
    if (aw_pop) begin
      wb_id_q    <= aw_id;
      wb_hi_q    <= aw_addr[32:12];
      wb_addr_q  <= aw_addr[11:0];
      wb_next_q  <= aw_next;
      wb_size_q  <= aw_size;
      wb_wrap_q  <= aw_wrap;
      wb_wmask_q <= aw_wmask;
      wb_left_q  <= aw_len;
      wb_resp_q  <= aw_resp;
    end else if (beat_go) begin
      wb_addr_q <= wb_next_q;
      wb_next_q <= wb_step;
      wb_left_q <= wb_left_q - 8'd1;
    end
    if (beat_go && !beat_err_q) begin
      acc_line_q <= beat_line;
    end
  end

  // Register the error flag with the burst, to keep the response compare off the write buffer
  // request
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_err_q <= 1'b0;
    end else if (aw_pop) begin
      beat_err_q <= (aw_resp != ARD_RESP_OKAY);
    end
  end

  // Keep BREADY off the entries' enables: a pop only moves the read pointer
  ard_axi_ring #(
      .WIDTH(BQ_W),
      .DEPTH(4),
      .PTR_W(2),
      .CNT_W(3)
  ) u_b_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (bq_push),
      .push_data ({wb_id_q, wb_resp_q, (beat_err_q ? 8'd0 : wb_nacc_q + 8'd1)}),
      .pop       (bq_pop),
      .head_valid(bq_valid),
      .head_data (bq_head),
      .full      (bq_full)
  );

  // Send B once every access of the burst is visible. The count takes off the accesses of a
  // popped burst a cycle late, because the pop follows BREADY from the port, so the check
  // subtracts the pending pop itself.
  reg  [9:0] vis_count_q;
  reg        vis_pop_q;
  reg  [7:0] vis_pop_nacc_q;
  reg        b_valid_q;
  reg  [7:0] b_id_q;
  reg  [1:0] b_resp_q;
  wire [7:0] bq_nacc = bq_head[7:0];
  wire [7:0] vis_pending = vis_pop_q ? vis_pop_nacc_q : 8'd0;
  wire [9:0] vis_avail = vis_count_q - {2'd0, vis_pending};
  wire       vis_enough = ({3'd0, bq_nacc} + {3'd0, vis_pending}) <= {1'b0, vis_count_q};

  assign bq_pop = bq_valid && vis_enough && (!b_valid_q || s_bready);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vis_count_q    <= 10'd0;
      vis_pop_q      <= 1'b0;
      vis_pop_nacc_q <= 8'd0;
      b_valid_q      <= 1'b0;
      b_id_q         <= 8'd0;
      b_resp_q       <= 2'd0;
    end else begin
      vis_count_q    <= vis_avail + {9'd0, txq_wr_vis};
      vis_pop_q      <= bq_pop;
      vis_pop_nacc_q <= bq_nacc;
      if (bq_pop) begin
        b_valid_q <= 1'b1;
        b_id_q    <= bq_head[17:10];
        b_resp_q  <= bq_head[9:8];
      end else if (s_bready) begin
        b_valid_q <= 1'b0;
      end
    end
  end

  assign s_bvalid  = b_valid_q;
  assign s_bid     = b_id_q;
  assign s_bresp   = b_resp_q;

  assign s_awready = rst_n && !aw_full;
  assign s_wready  = rst_n && !wf_full && (aw_valid || wb_active_q);

endmodule
