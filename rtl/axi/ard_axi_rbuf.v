// Read return buffer

module ard_axi_rbuf (
    input            clk,
    input            rst_n,
    input            csr_bl32,
    input  [    7:0] rs_alloc_req,
    output [    7:0] rs_alloc_valid,
    output [    6:0] rs_alloc_line,
    input  [8*7-1:0] rp_lk_line,
    input  [8*2-1:0] rp_lk_beat,
    input  [    7:0] rp_rb_valid,
    input  [8*7-1:0] rp_rb_line,
    input  [8*2-1:0] rp_rb_beat,
    output [    7:0] rp_rb_gnt,
    output [    7:0] rp_rb_ready,
    output [    7:0] rp_rb_err,
    output [  511:0] rb_rd_data,
    input  [    7:0] rp_free_valid,
    input  [8*7-1:0] rp_free_line,
    output [    7:0] rp_free_ready,
    input            dp_rb_wr_valid,
    input  [    6:0] dp_rb_wr_line,
    input  [    1:0] dp_rb_wr_beat,
    input  [  127:0] dp_rb_wr_data,
    input            dp_rb_wr_err,
    input            fwd_wr_valid,
    input  [    6:0] fwd_wr_line,
    input  [    1:0] fwd_wr_beat,
    input  [  127:0] fwd_wr_data,
    output [    7:0] axi_rd_done
);

  // Only part of the shared set is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "ard_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  wire    [  1:0] line_last_beat = csr_bl32 ? 2'd3 : 2'd1;

  // Beat written and beat error flags, cleared when the line is reserved
  reg     [511:0] rb_valid_q;
  reg     [511:0] rb_err_q;
  wire            al_valid;
  wire    [  2:0] al_port;
  wire    [  6:0] al_line;
  integer         port;
  integer         slice;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rb_valid_q <= 512'd0;
      rb_err_q   <= 512'd0;
    end else begin
      if (al_valid) begin
        rb_valid_q[al_line*4+:4] <= 4'd0;
      end
      if (dp_rb_wr_valid) begin
        rb_valid_q[{dp_rb_wr_line, dp_rb_wr_beat}] <= 1'b1;
        rb_err_q[{dp_rb_wr_line, dp_rb_wr_beat}]   <= dp_rb_wr_err;
      end
      if (fwd_wr_valid) begin
        rb_valid_q[{fwd_wr_line, fwd_wr_beat}] <= 1'b1;
        rb_err_q[{fwd_wr_line, fwd_wr_beat}]   <= 1'b0;
      end
    end
  end

  // Look up the beat each port needs next. The line is read first and the beat last, because
  // the beat index arrives late through the burst-length setting.
  reg [7:0] rb_ready;
  reg [7:0] rb_err;
  reg [3:0] lk_valid;
  reg [3:0] lk_err;

  always @(*) begin
    for (port = 0; port < 8; port = port + 1) begin
      lk_valid = rb_valid_q[rp_lk_line[port*7+:7]*4+:4];
      lk_err = rb_err_q[rp_lk_line[port*7+:7]*4+:4];
      rb_ready[port] = lk_valid[rp_lk_beat[port*2+:2]];
      rb_err[port] = lk_err[rp_lk_beat[port*2+:2]];
    end
  end

  assign rp_rb_ready = rb_ready;
  assign rp_rb_err   = rb_err;

  // Last beat of each port's released line written
  reg [7:0] rb_complete;

  always @(*) begin
    for (port = 0; port < 8; port = port + 1) begin
      rb_complete[port] = rb_valid_q[{rp_free_line[port*7+:7], line_last_beat}];
    end
  end

  assign rp_free_ready = rb_complete;

  // Per-slice read arbiters. Each slice takes the first requesting port after its last grant.
  `include "ard_rr_pick.vh"

  reg [ 7:0] rd_gnt;
  reg [ 3:0] rd_found;
  reg [11:0] rd_start_q;
  reg [11:0] rd_pick;
  reg [ 7:0] rd_req;
  reg [ 7:0] rd_first;

  always @(*) begin
    rd_gnt   = 8'd0;
    rd_found = 4'd0;
    rd_pick  = 12'd0;
    for (slice = 0; slice < 4; slice = slice + 1) begin
      for (port = 0; port < 8; port = port + 1) begin
        rd_req[port] = rp_rb_valid[port] && (rp_rb_beat[port*2+:2] == slice[1:0]);
      end
      rd_first = ard_rr_pick(rd_req, rd_start_q[slice*3+:3]);
      rd_found[slice] = |rd_req;
      rd_gnt = rd_gnt | rd_first;
      for (port = 0; port < 8; port = port + 1) begin
        rd_pick[slice*3+:3] = rd_pick[slice*3+:3] | ({3{rd_first[port]}} & port[2:0]);
      end
    end
  end

  assign rp_rb_gnt = rd_gnt;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_start_q <= {4{3'd1}};
    end else begin
      for (slice = 0; slice < 4; slice = slice + 1) begin
        if (rd_found[slice]) begin
          rd_start_q[slice*3+:3] <= rd_pick[slice*3+:3] + 3'd1;
        end
      end
    end
  end

  // Four beat slices, DRAM data first, forward copies fill the gaps
  genvar beat;
  generate
    for (beat = 0; beat < 4; beat = beat + 1) begin : g_slice
      wire       slice_dp = dp_rb_wr_valid && (dp_rb_wr_beat == beat);
      wire       slice_fwd = fwd_wr_valid && (fwd_wr_beat == beat);
      wire [2:0] slice_port = rd_pick[beat*3+:3];

      ard_ram_1r1w #(
          .DEPTH (128),
          .WIDTH (128),
          .ADDR_W(7)
      ) u_ram (
          .clk    (clk),
          .wr_en  (slice_dp || slice_fwd),
          .wr_addr(slice_dp ? dp_rb_wr_line : fwd_wr_line),
          .wr_be  (16'hffff),
          .wr_data(slice_dp ? dp_rb_wr_data : fwd_wr_data),
          .rd_en  (rd_found[beat]),
          .rd_addr(rp_rb_line[slice_port*7+:7]),
          .rd_data(rb_rd_data[beat*128+:128])
      );
    end
  endgenerate

  // Access complete after its last beat
  wire [383:0] rb_owner;
  wire         done_dp = dp_rb_wr_valid && (dp_rb_wr_beat == line_last_beat);
  wire         done_fwd = fwd_wr_valid && (fwd_wr_beat == line_last_beat);
  wire [  6:0] done_line = done_dp ? dp_rb_wr_line : fwd_wr_line;
  wire [  2:0] done_port = rb_owner[done_line*3+:3];
  reg  [  7:0] done_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= 8'd0;
    end else begin
      done_q <= (done_dp || done_fwd) ? (8'd1 << done_port) : 8'd0;
    end
  end

  assign axi_rd_done = done_q;

  // Line frees from the R channels
  reg [  7:0] fr_valid_q;
  reg [ 55:0] fr_line_q;
  reg [127:0] fr_set;
  reg [  7:0] fr_num;
  reg [ 15:0] fr_port_num;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fr_valid_q <= 8'd0;
      fr_line_q  <= 56'd0;
    end else begin
      fr_valid_q <= rp_free_valid;
      for (port = 0; port < 8; port = port + 1) begin
        if (rp_free_valid[port]) begin
          fr_line_q[port*7+:7] <= rp_free_line[port*7+:7];
        end
      end
    end
  end

  always @(*) begin
    fr_set = 128'd0;
    fr_num = 8'd0;
    for (port = 0; port < 8; port = port + 1) begin
      fr_set = fr_set | ({127'd0, fr_valid_q[port]} << fr_line_q[port*7+:7]);
      fr_num = fr_num + {7'd0, fr_valid_q[port]};
      fr_port_num[port*2+:2] = {1'b0, fr_valid_q[port]};
    end
  end

  // Free list
  ard_axi_alloc #(
      .NLINE (ARD_RBL_N),
      .LINE_W(ARD_RBL_W),
      .NPORT (ARD_NPORT),
      .PORT_W(ARD_PORT_W),
      .QUOTA (ARD_PORT_QUOTA)
  ) u_alloc (
      .clk          (clk),
      .rst_n        (rst_n),
      .alloc_req    (rs_alloc_req),
      .alloc_valid  (al_valid),
      .alloc_port   (al_port),
      .alloc_line   (al_line),
      .free_set     (fr_set),
      .free_num     (fr_num),
      .free_port_num(fr_port_num),
      .owner        (rb_owner)
  );

  assign rs_alloc_valid = {7'd0, al_valid} << al_port;
  assign rs_alloc_line  = al_line;

endmodule
