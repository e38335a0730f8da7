// AXI read port: R beats from the return buffer in AR order

module ard_axi_rport (
    input          clk,
    input          rst_n,
    input          csr_bl32,
    input          rs_info_push,
    input  [ 45:0] rs_info_data,
    output         rs_info_full,
    input          rs_line_push,
    input  [  6:0] rs_line_data,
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

  // Bursts in AR order
  wire              info_valid;
  wire [INFO_W-1:0] info_head;
  wire              info_pop;

  ard_axi_fifo #(
      .WIDTH(INFO_W),
      .DEPTH(4),
      .CNT_W(3)
  ) u_info_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (rs_info_push),
      .push_data (rs_info_data),
      .pop       (info_pop),
      .head_valid(info_valid),
      .head_data (info_head),
      .full      (rs_info_full)
  );

  // Reserved lines in split order
  wire       line_valid;
  wire [6:0] line_head;
  wire       line_pop;

  ard_axi_fifo #(
      .WIDTH(7),
      .DEPTH(32),
      .CNT_W(6)
  ) u_line_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (rs_line_push),
      .push_data (rs_line_data),
      .pop       (line_pop),
      .head_valid(line_valid),
      .head_data (line_head),
      .full      (rs_line_full)
  );

  // Burst being returned
  reg re_active_q;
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

  assign line_pop      = beat_go && beat_pops;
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

  // Load the next burst, also in the cycle the previous one ends
  assign info_pop = info_valid && (!re_active_q || (beat_go && beat_last));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      re_active_q  <= 1'b0;
      req_valid_q  <= 1'b0;
      s1_valid_q   <= 1'b0;
      out_credit_q <= 3'd0;
    end else begin
      if (info_pop) begin
        re_active_q <= 1'b1;
      end else if (beat_go && beat_last) begin
        re_active_q <= 1'b0;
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
    if (info_pop) begin
      re_id_q    <= info_head[45:38];
      re_left_q  <= info_head[37:30];
      re_size_q  <= info_head[29:27];
      re_wrap_q  <= info_head[26];
      re_addr_q  <= info_head[25:14];
      re_next_q  <= step_addr(info_head[25:14], info_head[29:27], info_head[26], info_head[13:2]);
      re_wmask_q <= info_head[13:2];
      re_resp_q  <= info_head[1:0];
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
