// AXI4 slave ports, write buffer and return buffer

module ard_axi (
    input              clk,
    input              rst_n,
    input              seq_running,
    input  [     33:0] map_data_limit,
    input              csr_bl32,
    input  [      7:0] s_awvalid,
    output [      7:0] s_awready,
    input  [  8*8-1:0] s_awid,
    input  [ 8*33-1:0] s_awaddr,
    input  [  8*8-1:0] s_awlen,
    input  [  8*3-1:0] s_awsize,
    input  [  8*2-1:0] s_awburst,
    input  [      7:0] s_wvalid,
    output [      7:0] s_wready,
    input  [8*128-1:0] s_wdata,
    input  [ 8*16-1:0] s_wstrb,
    input  [      7:0] s_wlast,
    output [      7:0] s_bvalid,
    input  [      7:0] s_bready,
    output [  8*8-1:0] s_bid,
    output [  8*2-1:0] s_bresp,
    input  [      7:0] s_arvalid,
    output [      7:0] s_arready,
    input  [  8*8-1:0] s_arid,
    input  [ 8*33-1:0] s_araddr,
    input  [  8*8-1:0] s_arlen,
    input  [  8*3-1:0] s_arsize,
    input  [  8*2-1:0] s_arburst,
    output [      7:0] s_rvalid,
    input  [      7:0] s_rready,
    output [  8*8-1:0] s_rid,
    output [8*128-1:0] s_rdata,
    output [  8*2-1:0] s_rresp,
    output [      7:0] s_rlast,
    input  [      7:0] qos_rd_ready,
    input  [      7:0] qos_wr_ready,
    output [      7:0] axi_rd_valid,
    output [ 8*33-1:0] axi_rd_addr,
    output [  8*7-1:0] axi_rd_rbl,
    output [      7:0] axi_wr_valid,
    output [ 8*33-1:0] axi_wr_addr,
    output [  8*7-1:0] axi_wr_wbl,
    output [ 8*64-1:0] axi_wr_mask,
    output [      7:0] axi_rd_done,
    input  [      7:0] txq_wr_vis,
    input              txq_fwd_valid,
    input  [      6:0] txq_fwd_wbl,
    input  [      6:0] txq_fwd_rbl,
    input              txq_mrg_valid,
    input  [      6:0] txq_mrg_src,
    input  [      6:0] txq_mrg_dst,
    input  [     63:0] txq_mrg_mask,
    input              txq_free_valid,
    input  [      6:0] txq_free_wbl,
    input              dp_wb_rd_en,
    input  [      6:0] dp_wb_rd_line,
    input  [      1:0] dp_wb_rd_beat,
    output [    127:0] axi_wb_rd_data,
    input              dp_wbl_free_valid,
    input  [      6:0] dp_wbl_free_line,
    input              dp_rb_wr_valid,
    input  [      6:0] dp_rb_wr_line,
    input  [      1:0] dp_rb_wr_beat,
    input  [    127:0] dp_rb_wr_data,
    input              dp_rb_wr_err,
    input              dp_wb_wr_valid,
    input  [      6:0] dp_wb_wr_line,
    input  [      1:0] dp_wb_wr_beat,
    input  [    127:0] dp_wb_wr_data,
    input  [     15:0] dp_wb_wr_strb,
    output             axi_merge_done,
    output             axi_fwd_done
);

  // Only part of the shared set is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "ard_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Write side
  wire [      7:0] wp_alloc_req;
  wire [      7:0] wp_alloc_valid;
  wire [      6:0] wp_alloc_line;
  wire [      7:0] wp_wb_valid;
  wire [  8*2-1:0] wp_wb_beat;
  wire [  8*7-1:0] wp_wb_line;
  wire [8*128-1:0] wp_wb_data;
  wire [ 8*16-1:0] wp_wb_strb;
  wire [      7:0] wp_wb_gnt;

  // Read side
  wire [      7:0] rs_alloc_req;
  wire [      7:0] rs_alloc_valid;
  wire [      6:0] rs_alloc_line;
  wire [      7:0] rs_info_push;
  wire [ 8*46-1:0] rs_info_data;
  wire [      7:0] rs_info_full;
  wire [      7:0] rs_line_push;
  wire [  8*7-1:0] rs_line_data;
  wire [      7:0] rs_line_last;
  wire [      7:0] rs_line_full;
  wire [  8*7-1:0] rp_lk_line;
  wire [  8*2-1:0] rp_lk_beat;
  wire [      7:0] rp_rb_valid;
  wire [  8*7-1:0] rp_rb_line;
  wire [  8*2-1:0] rp_rb_beat;
  wire [      7:0] rp_rb_gnt;
  wire [      7:0] rp_rb_ready;
  wire [      7:0] rp_rb_err;
  wire [    511:0] rb_rd_data;
  wire [      7:0] rp_free_valid;
  wire [  8*7-1:0] rp_free_line;
  wire [      7:0] rp_free_ready;

  // Forward copy into the return buffer
  wire             fwd_wr_valid;
  wire [      6:0] fwd_wr_line;
  wire [      1:0] fwd_wr_beat;
  wire [    127:0] fwd_wr_data;

  genvar port;
  generate
    for (port = 0; port < ARD_NPORT; port = port + 1) begin : g_port
      ard_axi_wport u_wport (
          .clk           (clk),
          .rst_n         (rst_n),
          .seq_running   (seq_running),
          .map_data_limit(map_data_limit),
          .csr_bl32      (csr_bl32),
          .s_awvalid     (s_awvalid[port]),
          .s_awready     (s_awready[port]),
          .s_awid        (s_awid[port*8+:8]),
          .s_awaddr      (s_awaddr[port*33+:33]),
          .s_awlen       (s_awlen[port*8+:8]),
          .s_awsize      (s_awsize[port*3+:3]),
          .s_awburst     (s_awburst[port*2+:2]),
          .s_wvalid      (s_wvalid[port]),
          .s_wready      (s_wready[port]),
          .s_wdata       (s_wdata[port*128+:128]),
          .s_wstrb       (s_wstrb[port*16+:16]),
          .s_wlast       (s_wlast[port]),
          .s_bvalid      (s_bvalid[port]),
          .s_bready      (s_bready[port]),
          .s_bid         (s_bid[port*8+:8]),
          .s_bresp       (s_bresp[port*2+:2]),
          .axi_wr_valid  (axi_wr_valid[port]),
          .qos_wr_ready  (qos_wr_ready[port]),
          .axi_wr_addr   (axi_wr_addr[port*33+:33]),
          .axi_wr_wbl    (axi_wr_wbl[port*7+:7]),
          .axi_wr_mask   (axi_wr_mask[port*64+:64]),
          .txq_wr_vis    (txq_wr_vis[port]),
          .wp_alloc_req  (wp_alloc_req[port]),
          .wp_alloc_valid(wp_alloc_valid[port]),
          .wp_alloc_line (wp_alloc_line),
          .wp_wb_valid   (wp_wb_valid[port]),
          .wp_wb_beat    (wp_wb_beat[port*2+:2]),
          .wp_wb_line    (wp_wb_line[port*7+:7]),
          .wp_wb_data    (wp_wb_data[port*128+:128]),
          .wp_wb_strb    (wp_wb_strb[port*16+:16]),
          .wp_wb_gnt     (wp_wb_gnt[port])
      );

      ard_axi_rsplit u_rsplit (
          .clk           (clk),
          .rst_n         (rst_n),
          .seq_running   (seq_running),
          .map_data_limit(map_data_limit),
          .csr_bl32      (csr_bl32),
          .s_arvalid     (s_arvalid[port]),
          .s_arready     (s_arready[port]),
          .s_arid        (s_arid[port*8+:8]),
          .s_araddr      (s_araddr[port*33+:33]),
          .s_arlen       (s_arlen[port*8+:8]),
          .s_arsize      (s_arsize[port*3+:3]),
          .s_arburst     (s_arburst[port*2+:2]),
          .axi_rd_valid  (axi_rd_valid[port]),
          .qos_rd_ready  (qos_rd_ready[port]),
          .axi_rd_addr   (axi_rd_addr[port*33+:33]),
          .axi_rd_rbl    (axi_rd_rbl[port*7+:7]),
          .rs_alloc_req  (rs_alloc_req[port]),
          .rs_alloc_valid(rs_alloc_valid[port]),
          .rs_alloc_line (rs_alloc_line),
          .rs_info_push  (rs_info_push[port]),
          .rs_info_data  (rs_info_data[port*46+:46]),
          .rs_info_full  (rs_info_full[port]),
          .rs_line_push  (rs_line_push[port]),
          .rs_line_data  (rs_line_data[port*7+:7]),
          .rs_line_last  (rs_line_last[port]),
          .rs_line_full  (rs_line_full[port])
      );

      ard_axi_rport u_rport (
          .clk           (clk),
          .rst_n         (rst_n),
          .csr_bl32      (csr_bl32),
          .rs_info_push  (rs_info_push[port]),
          .rs_info_data  (rs_info_data[port*46+:46]),
          .rs_info_full  (rs_info_full[port]),
          .rs_line_push  (rs_line_push[port]),
          .rs_line_data  (rs_line_data[port*7+:7]),
          .rs_line_last  (rs_line_last[port]),
          .rs_line_full  (rs_line_full[port]),
          .rp_lk_line    (rp_lk_line[port*7+:7]),
          .rp_lk_beat    (rp_lk_beat[port*2+:2]),
          .rp_rb_valid   (rp_rb_valid[port]),
          .rp_rb_line    (rp_rb_line[port*7+:7]),
          .rp_rb_beat    (rp_rb_beat[port*2+:2]),
          .rp_rb_gnt     (rp_rb_gnt[port]),
          .rp_rb_ready   (rp_rb_ready[port]),
          .rp_rb_err     (rp_rb_err[port]),
          .rb_rd_data    (rb_rd_data),
          .rp_free_valid (rp_free_valid[port]),
          .rp_free_line  (rp_free_line[port*7+:7]),
          .rp_free_ready (rp_free_ready[port]),
          .dp_rb_wr_valid(dp_rb_wr_valid),
          .dp_rb_wr_line (dp_rb_wr_line),
          .dp_rb_wr_beat (dp_rb_wr_beat),
          .dp_rb_wr_data (dp_rb_wr_data),
          .dp_rb_wr_err  (dp_rb_wr_err),
          .fwd_wr_valid  (fwd_wr_valid),
          .fwd_wr_line   (fwd_wr_line),
          .fwd_wr_beat   (fwd_wr_beat),
          .fwd_wr_data   (fwd_wr_data),
          .s_rvalid      (s_rvalid[port]),
          .s_rready      (s_rready[port]),
          .s_rid         (s_rid[port*8+:8]),
          .s_rdata       (s_rdata[port*128+:128]),
          .s_rresp       (s_rresp[port*2+:2]),
          .s_rlast       (s_rlast[port])
      );
    end
  endgenerate

  ard_axi_wbuf u_wbuf (
      .clk              (clk),
      .rst_n            (rst_n),
      .csr_bl32         (csr_bl32),
      .wp_alloc_req     (wp_alloc_req),
      .wp_alloc_valid   (wp_alloc_valid),
      .wp_alloc_line    (wp_alloc_line),
      .wp_wb_valid      (wp_wb_valid),
      .wp_wb_beat       (wp_wb_beat),
      .wp_wb_line       (wp_wb_line),
      .wp_wb_data       (wp_wb_data),
      .wp_wb_strb       (wp_wb_strb),
      .wp_wb_gnt        (wp_wb_gnt),
      .dp_wb_rd_en      (dp_wb_rd_en),
      .dp_wb_rd_line    (dp_wb_rd_line),
      .dp_wb_rd_beat    (dp_wb_rd_beat),
      .axi_wb_rd_data   (axi_wb_rd_data),
      .dp_wbl_free_valid(dp_wbl_free_valid),
      .dp_wbl_free_line (dp_wbl_free_line),
      .txq_free_valid   (txq_free_valid),
      .txq_free_wbl     (txq_free_wbl),
      .txq_mrg_valid    (txq_mrg_valid),
      .txq_mrg_src      (txq_mrg_src),
      .txq_mrg_dst      (txq_mrg_dst),
      .txq_mrg_mask     (txq_mrg_mask),
      .axi_merge_done   (axi_merge_done),
      .txq_fwd_valid    (txq_fwd_valid),
      .txq_fwd_wbl      (txq_fwd_wbl),
      .txq_fwd_rbl      (txq_fwd_rbl),
      .axi_fwd_done     (axi_fwd_done),
      .dp_rb_wr_valid   (dp_rb_wr_valid),
      .dp_rb_wr_beat    (dp_rb_wr_beat),
      .dp_wb_wr_valid   (dp_wb_wr_valid),
      .dp_wb_wr_line    (dp_wb_wr_line),
      .dp_wb_wr_beat    (dp_wb_wr_beat),
      .dp_wb_wr_data    (dp_wb_wr_data),
      .dp_wb_wr_strb    (dp_wb_wr_strb),
      .fwd_wr_valid     (fwd_wr_valid),
      .fwd_wr_line      (fwd_wr_line),
      .fwd_wr_beat      (fwd_wr_beat),
      .fwd_wr_data      (fwd_wr_data)
  );

  ard_axi_rbuf u_rbuf (
      .clk           (clk),
      .rst_n         (rst_n),
      .csr_bl32      (csr_bl32),
      .rs_alloc_req  (rs_alloc_req),
      .rs_alloc_valid(rs_alloc_valid),
      .rs_alloc_line (rs_alloc_line),
      .rp_lk_line    (rp_lk_line),
      .rp_lk_beat    (rp_lk_beat),
      .rp_rb_valid   (rp_rb_valid),
      .rp_rb_line    (rp_rb_line),
      .rp_rb_beat    (rp_rb_beat),
      .rp_rb_gnt     (rp_rb_gnt),
      .rp_rb_ready   (rp_rb_ready),
      .rp_rb_err     (rp_rb_err),
      .rb_rd_data    (rb_rd_data),
      .rp_free_valid (rp_free_valid),
      .rp_free_line  (rp_free_line),
      .rp_free_ready (rp_free_ready),
      .dp_rb_wr_valid(dp_rb_wr_valid),
      .dp_rb_wr_line (dp_rb_wr_line),
      .dp_rb_wr_beat (dp_rb_wr_beat),
      .dp_rb_wr_data (dp_rb_wr_data),
      .dp_rb_wr_err  (dp_rb_wr_err),
      .fwd_wr_valid  (fwd_wr_valid),
      .fwd_wr_line   (fwd_wr_line),
      .fwd_wr_beat   (fwd_wr_beat),
      .fwd_wr_data   (fwd_wr_data),
      .axi_rd_done   (axi_rd_done)
  );

endmodule
