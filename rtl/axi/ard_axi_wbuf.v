// Shared write buffer with merge and forward copies

module ard_axi_wbuf (
    input              clk,
    input              rst_n,
    input              csr_bl32,
    input  [      7:0] wp_alloc_req,
    output [      7:0] wp_alloc_valid,
    output [      6:0] wp_alloc_line,
    input  [      7:0] wp_wb_valid,
    input  [  8*2-1:0] wp_wb_beat,
    input  [  8*7-1:0] wp_wb_line,
    input  [8*128-1:0] wp_wb_data,
    input  [ 8*16-1:0] wp_wb_strb,
    output [      7:0] wp_wb_gnt,
    input              dp_wb_rd_en,
    input  [      6:0] dp_wb_rd_line,
    input  [      1:0] dp_wb_rd_beat,
    output [    127:0] axi_wb_rd_data,
    input              dp_wbl_free_valid,
    input  [      6:0] dp_wbl_free_line,
    input              txq_free_valid,
    input  [      6:0] txq_free_wbl,
    input              txq_mrg_valid,
    input  [      6:0] txq_mrg_src,
    input  [      6:0] txq_mrg_dst,
    input  [     63:0] txq_mrg_mask,
    output             axi_merge_done,
    input              txq_fwd_valid,
    input  [      6:0] txq_fwd_wbl,
    input  [      6:0] txq_fwd_rbl,
    output             axi_fwd_done,
    input              dp_rb_wr_valid,
    input  [      1:0] dp_rb_wr_beat,
    input              dp_wb_wr_valid,
    input  [      6:0] dp_wb_wr_line,
    input  [      1:0] dp_wb_wr_beat,
    input  [    127:0] dp_wb_wr_data,
    input  [     15:0] dp_wb_wr_strb,
    output             fwd_wr_valid,
    output [      6:0] fwd_wr_line,
    output [      1:0] fwd_wr_beat,
    output [    127:0] fwd_wr_data
);

  // Only part of the shared set is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "ard_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  wire [1:0] line_last_beat = csr_bl32 ? 2'd3 : 2'd1;

  // Slice read data
  wire [511:0] wb_rd_data;

  // Merge copy state
  reg mg_active_q;
  reg [6:0] mg_src_q;
  reg [6:0] mg_dst_q;
  reg [63:0] mg_mask_q;
  reg [1:0] mg_rd_beat_q;
  reg mg_rd_all_q;
  reg mg_wr_valid_q;
  reg [1:0] mg_wr_beat_q;
  reg mg_wr_last_q;
  reg mg_done_q;

  // Forward copy state
  reg fw_active_q;
  reg [6:0] fw_wbl_q;
  reg [6:0] fw_rbl_q;
  reg [1:0] fw_rd_beat_q;
  reg fw_rd_all_q;
  reg fw_s1_valid_q;
  reg [1:0] fw_s1_beat_q;
  reg fw_hold_valid_q;
  reg [1:0] fw_hold_beat_q;
  reg [127:0] fw_hold_data_q;
  reg fw_done_q;

  // Register the read-modify-write beat, written the next cycle
  reg         rm_valid_q;
  reg [  6:0] rm_line_q;
  reg [  1:0] rm_beat_q;
  reg [127:0] rm_data_q;
  reg [ 15:0] rm_strb_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rm_valid_q <= 1'b0;
    end else begin
      rm_valid_q <= dp_wb_wr_valid;
    end
  end

  always @(posedge clk) begin
    if (dp_wb_wr_valid) begin
      rm_line_q <= dp_wb_wr_line;
      rm_beat_q <= dp_wb_wr_beat;
      rm_data_q <= dp_wb_wr_data;
      rm_strb_q <= dp_wb_wr_strb;
    end
  end

  // Slices whose W beat was refused last cycle
  reg [3:0] wb_owed_q;

  // The DRAM write stream owns its slice read port. A merge read steps aside for a read-modify-write
  // beat bound for the same slice next cycle, and for a slice whose W beat was just refused.
  wire mg_rd = mg_active_q && !mg_rd_all_q && !(dp_wb_rd_en && (dp_wb_rd_beat == mg_rd_beat_q)) &&
      !(dp_wb_wr_valid && (dp_wb_wr_beat == mg_rd_beat_q)) && !wb_owed_q[mg_rd_beat_q];
  wire fw_wr = fw_hold_valid_q && !(dp_rb_wr_valid && (dp_rb_wr_beat == fw_hold_beat_q));
  wire fw_rd = fw_active_q && !fw_rd_all_q && !fw_s1_valid_q && (!fw_hold_valid_q || fw_wr) &&
      !(dp_wb_rd_en && (dp_wb_rd_beat == fw_rd_beat_q)) && !(mg_rd && (mg_rd_beat_q == fw_rd_beat_q));
  wire fw_last = fw_wr && (fw_hold_beat_q == line_last_beat);
  wire mg_last = mg_wr_valid_q && mg_wr_last_q;

  // Merge copy: read src beat, write dst beat under the mask next cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mg_active_q   <= 1'b0;
      mg_rd_all_q   <= 1'b0;
      mg_wr_valid_q <= 1'b0;
      mg_done_q     <= 1'b0;
    end else begin
      if (txq_mrg_valid) begin
        mg_active_q <= 1'b1;
        mg_rd_all_q <= 1'b0;
      end else begin
        if (mg_rd && (mg_rd_beat_q == line_last_beat)) begin
          mg_rd_all_q <= 1'b1;
        end
        if (mg_last) begin
          mg_active_q <= 1'b0;
        end
      end
      mg_wr_valid_q <= mg_rd;
      mg_done_q     <= mg_last;
    end
  end

  always @(posedge clk) begin
    if (txq_mrg_valid) begin
      mg_src_q     <= txq_mrg_src;
      mg_dst_q     <= txq_mrg_dst;
      mg_mask_q    <= txq_mrg_mask;
      mg_rd_beat_q <= 2'd0;
    end else if (mg_rd) begin
      mg_rd_beat_q <= mg_rd_beat_q + 2'd1;
    end
    if (mg_rd) begin
      mg_wr_beat_q <= mg_rd_beat_q;
      mg_wr_last_q <= (mg_rd_beat_q == line_last_beat);
    end
  end

  assign axi_merge_done = mg_done_q;

  // Forward copy: read a beat, hold it, write it when the return slice is free
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fw_active_q     <= 1'b0;
      fw_rd_all_q     <= 1'b0;
      fw_s1_valid_q   <= 1'b0;
      fw_hold_valid_q <= 1'b0;
      fw_done_q       <= 1'b0;
    end else begin
      if (txq_fwd_valid) begin
        fw_active_q <= 1'b1;
        fw_rd_all_q <= 1'b0;
      end else begin
        if (fw_rd && (fw_rd_beat_q == line_last_beat)) begin
          fw_rd_all_q <= 1'b1;
        end
        if (fw_last) begin
          fw_active_q <= 1'b0;
        end
      end
      fw_s1_valid_q <= fw_rd;
      if (fw_s1_valid_q) begin
        fw_hold_valid_q <= 1'b1;
      end else if (fw_wr) begin
        fw_hold_valid_q <= 1'b0;
      end
      fw_done_q <= fw_last;
    end
  end

  always @(posedge clk) begin
    if (txq_fwd_valid) begin
      fw_wbl_q     <= txq_fwd_wbl;
      fw_rbl_q     <= txq_fwd_rbl;
      fw_rd_beat_q <= 2'd0;
    end else if (fw_rd) begin
      fw_rd_beat_q <= fw_rd_beat_q + 2'd1;
    end
    if (fw_rd) begin
      fw_s1_beat_q <= fw_rd_beat_q;
    end
    if (fw_s1_valid_q) begin
      fw_hold_beat_q <= fw_s1_beat_q;
      fw_hold_data_q <= wb_rd_data[{fw_s1_beat_q, 7'd0}+:128];
    end
  end

  assign axi_fwd_done = fw_done_q;
  assign fwd_wr_valid = fw_wr;
  assign fwd_wr_line  = fw_rbl_q;
  assign fwd_wr_beat  = fw_hold_beat_q;
  assign fwd_wr_data  = fw_hold_data_q;

  // DRAM write stream data the cycle after its read
  reg [1:0] dp_beat_q;

  always @(posedge clk) begin
    if (dp_wb_rd_en) begin
      dp_beat_q <= dp_wb_rd_beat;
    end
  end

  assign axi_wb_rd_data = wb_rd_data[{dp_beat_q, 7'd0}+:128];

  // Per-slice W beat arbiters, after read-modify-write and merge writes. Each slice takes the first
  // requesting port after its last grant and steers its RAM write by the one-hot grant.
  `include "ard_rr_pick.vh"

  wire    [ 3:0] wb_taken;
  reg     [ 3:0] wb_want;
  reg     [ 7:0] wb_gnt;
  reg     [ 3:0] wb_found;
  reg     [11:0] wb_start_q;
  reg     [11:0] wb_pick;
  reg     [31:0] wb_hot;
  reg     [ 7:0] wb_req;
  reg     [ 7:0] wb_first;
  integer        slice;
  integer        req_port;

  always @(*) begin
    wb_gnt   = 8'd0;
    wb_found = 4'd0;
    wb_want  = 4'd0;
    wb_pick  = 12'd0;
    wb_hot   = 32'd0;
    for (slice = 0; slice < 4; slice = slice + 1) begin
      for (req_port = 0; req_port < 8; req_port = req_port + 1) begin
        wb_want[slice] = wb_want[slice] ||
            (wp_wb_valid[req_port] && (wp_wb_beat[req_port*2+:2] == slice[1:0]));
        wb_req[req_port] = wp_wb_valid[req_port] && (wp_wb_beat[req_port*2+:2] == slice[1:0]) &&
            !wb_taken[slice];
      end
      wb_first = ard_rr_pick(wb_req, wb_start_q[slice*3+:3]);
      wb_found[slice] = |wb_req;
      wb_hot[slice*8+:8] = wb_first;
      wb_gnt = wb_gnt | wb_first;
      for (req_port = 0; req_port < 8; req_port = req_port + 1) begin
        wb_pick[slice*3+:3] = wb_pick[slice*3+:3] | ({3{wb_first[req_port]}} & req_port[2:0]);
      end
    end
  end

  assign wp_wb_gnt = wb_gnt;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_start_q <= {4{3'd1}};
      wb_owed_q  <= 4'd0;
    end else begin
      wb_owed_q <= wb_want & wb_taken;
      for (slice = 0; slice < 4; slice = slice + 1) begin
        if (wb_found[slice]) begin
          wb_start_q[slice*3+:3] <= wb_pick[slice*3+:3] + 3'd1;
        end
      end
    end
  end

  // Four beat slices
  genvar beat;
  generate
    for (beat = 0; beat < 4; beat = beat + 1) begin : g_slice
      wire slice_rm_wr = rm_valid_q && (rm_beat_q == beat);
      wire slice_mg_wr = mg_wr_valid_q && (mg_wr_beat_q == beat);
      wire [7:0] slice_hot = wb_hot[beat*8+:8];
      reg [6:0] slice_port_line;
      reg [15:0] slice_port_strb;
      reg [127:0] slice_port_data;
      integer src;

      // Steer the granted port's beat
      always @(*) begin
        slice_port_line = 7'd0;
        slice_port_strb = 16'd0;
        slice_port_data = 128'd0;
        for (src = 0; src < 8; src = src + 1) begin
          slice_port_line = slice_port_line | ({7{slice_hot[src]}} & wp_wb_line[src*7+:7]);
          slice_port_strb = slice_port_strb | ({16{slice_hot[src]}} & wp_wb_strb[src*16+:16]);
          slice_port_data = slice_port_data | ({128{slice_hot[src]}} & wp_wb_data[src*128+:128]);
        end
      end

      wire slice_wr_en = slice_rm_wr || slice_mg_wr || wb_found[beat];
      wire [6:0] slice_wr_addr = slice_rm_wr ? rm_line_q : (slice_mg_wr ? mg_dst_q : slice_port_line);
      wire [15:0] slice_wr_be = slice_rm_wr ? rm_strb_q :
          (slice_mg_wr ? mg_mask_q[beat*16+:16] : slice_port_strb);
      wire [127:0] slice_wr_data = slice_rm_wr ? rm_data_q :
          (slice_mg_wr ? wb_rd_data[beat*128+:128] : slice_port_data);

      assign wb_taken[beat] = slice_rm_wr || slice_mg_wr;
      wire slice_dp_rd = dp_wb_rd_en && (dp_wb_rd_beat == beat);
      wire slice_mg_rd = mg_rd && (mg_rd_beat_q == beat);
      wire slice_fw_rd = fw_rd && (fw_rd_beat_q == beat);
      wire [6:0] slice_rd_addr = slice_dp_rd ? dp_wb_rd_line : (slice_mg_rd ? mg_src_q : fw_wbl_q);

      ard_ram_1r1w #(
          .DEPTH (128),
          .WIDTH (128),
          .ADDR_W(7)
      ) u_ram (
          .clk    (clk),
          .wr_en  (slice_wr_en),
          .wr_addr(slice_wr_addr),
          .wr_be  (slice_wr_be),
          .wr_data(slice_wr_data),
          .rd_en  (slice_dp_rd || slice_mg_rd || slice_fw_rd),
          .rd_addr(slice_rd_addr),
          .rd_data(wb_rd_data[beat*128+:128])
      );
    end
  endgenerate

  // Line frees: DRAM write done, adopted line, merged source
  reg       fr_dp_q;
  reg [6:0] fr_dp_line_q;
  reg       fr_txq_q;
  reg [6:0] fr_txq_line_q;
  reg       fr_mg_q;
  reg [6:0] fr_mg_line_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fr_dp_q       <= 1'b0;
      fr_txq_q      <= 1'b0;
      fr_mg_q       <= 1'b0;
      fr_dp_line_q  <= 7'd0;
      fr_txq_line_q <= 7'd0;
      fr_mg_line_q  <= 7'd0;
    end else begin
      fr_dp_q  <= dp_wbl_free_valid;
      fr_txq_q <= txq_free_valid;
      fr_mg_q  <= mg_last;
      if (dp_wbl_free_valid) begin
        fr_dp_line_q <= dp_wbl_free_line;
      end
      if (txq_free_valid) begin
        fr_txq_line_q <= txq_free_wbl;
      end
      if (mg_last) begin
        fr_mg_line_q <= mg_src_q;
      end
    end
  end

  wire    [383:0] wb_owner;
  wire    [  2:0] fr_dp_port = wb_owner[fr_dp_line_q*3+:3];
  wire    [  2:0] fr_txq_port = wb_owner[fr_txq_line_q*3+:3];
  wire    [  2:0] fr_mg_port = wb_owner[fr_mg_line_q*3+:3];
  reg     [ 15:0] fr_port_num;
  integer         port;

  always @(*) begin
    for (port = 0; port < 8; port = port + 1) begin
      fr_port_num[port*2+:2] = {1'b0, fr_dp_q && (fr_dp_port == port[2:0])} +
          {1'b0, fr_txq_q && (fr_txq_port == port[2:0])} + {1'b0, fr_mg_q && (fr_mg_port == port[2:0])};
    end
  end

  wire [127:0] fr_set = ({127'd0, fr_dp_q} << fr_dp_line_q) | ({127'd0, fr_txq_q} << fr_txq_line_q) |
      ({127'd0, fr_mg_q} << fr_mg_line_q);
  wire [7:0] fr_num = {7'd0, fr_dp_q} + {7'd0, fr_txq_q} + {7'd0, fr_mg_q};

  // Free list
  wire al_valid;
  wire [2:0] al_port;

  ard_axi_alloc #(
      .NLINE (ARD_WBL_N),
      .LINE_W(ARD_WBL_W),
      .NPORT (ARD_NPORT),
      .PORT_W(ARD_PORT_W),
      .QUOTA (ARD_PORT_QUOTA)
  ) u_alloc (
      .clk          (clk),
      .rst_n        (rst_n),
      .alloc_req    (wp_alloc_req),
      .alloc_valid  (al_valid),
      .alloc_port   (al_port),
      .alloc_line   (wp_alloc_line),
      .free_set     (fr_set),
      .free_num     (fr_num),
      .free_port_num(fr_port_num),
      .owner        (wb_owner)
  );

  assign wp_alloc_valid = {7'd0, al_valid} << al_port;

endmodule
