// Read port return stages and R output

module ard_axi_rret (
    input          clk,
    input          rst_n,
    input          beat_go,
    input          beat_ram,
    input          beat_direct,
    input          beat_err,
    input          beat_last,
    input          beat_byp_dp,
    input          beat_src_err,
    input  [  6:0] line_head,
    input  [  1:0] beat_slice,
    input  [  7:0] re_id_q,
    input  [  1:0] re_resp_q,
    input          re_end,
    input  [ 15:0] re_stamp,
    output         beat_credit,
    output         rp_rb_valid,
    output [  6:0] rp_rb_line,
    output [  1:0] rp_rb_beat,
    input          rp_rb_gnt,
    input          rp_rb_err,
    input  [511:0] rb_rd_data,
    input  [127:0] dp_rb_wr_data,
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

  localparam OUT_W = 139;
  localparam OUT_DEPTH = 4;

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
  reg [2:0] out_credit_q;

  assign beat_credit = (out_credit_q != OUT_DEPTH[2:0]);
  assign rp_rb_valid = req_valid_q;
  assign rp_rb_line  = req_line_q;
  assign rp_rb_beat  = req_beat_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q  <= 1'b0;
      s1_valid_q   <= 1'b0;
      out_credit_q <= 3'd0;
    end else begin
      if (beat_go && beat_ram) begin
        req_valid_q <= 1'b1;
      end else if (rp_rb_gnt) begin
        req_valid_q <= 1'b0;
      end
      s1_valid_q   <= (beat_go && beat_direct) || rp_rb_gnt;
      out_credit_q <= out_credit_q + {2'd0, beat_go} - {2'd0, s_rready && out_valid};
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
      .push_data (re_stamp),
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
