// Inline ECC unit

module ard_ecc (
    clk,
    rst_n,
    csr_ecc_en,
    csr_bl32,
    csr_ecc_flush,
    csr_ecc_drain_after,
    csr_scrub_en,
    csr_scrub_init,
    csr_scrub_start,
    csr_scrub_end,
    csr_scrub_interval,
    map_data_limit,
    seq_running,
    ecc_flush_busy,
    ecc_dirty,
    ecc_wb_drain,
    scrub_init_busy,
    scrub_init_done,
    txq_ecc_req_valid,
    txq_ecc_req_wr,
    txq_ecc_req_idx,
    txq_ecc_req_laddr,
    txq_ecc_req_rt,
    txq_ecc_req_port,
    ecc_rsp_valid,
    ecc_rsp_wr,
    ecc_rsp_idx,
    ecc_rsp_ok,
    ecc_rsp_ready,
    ecc_rsp_line,
    ecc_line_full,
    ecc_ird_valid,
    ecc_ird_tag,
    ecc_ird_laddr,
    ecc_ird_eline,
    ecc_ird_class,
    ecc_ird_rsv,
    qos_ird_ready,
    ecc_iwr_valid,
    ecc_iwr_src,
    ecc_iwr_buf,
    ecc_iwr_mask,
    ecc_iwr_laddr,
    ecc_iwr_eline,
    ecc_iwr_class,
    ecc_iwr_rsv,
    qos_iwr_ready,
    txq_wr_ins_valid,
    txq_wr_ins_laddr,
    scrub_wb_stale,
    txq_scrub_wb_drop,
    bnk_col_issue_valid,
    bnk_col_issue_wr,
    bnk_col_issue_idx,
    bnk_wr_issue_valid,
    bnk_wr_issue_wbl,
    col_wsrc,
    ecc_chk_valid,
    ecc_chk_data,
    ecc_chk_laddr,
    ecc_chk_port,
    dp_chk_pop,
    dp_wchk_valid,
    dp_wchk_beat,
    dp_wchk_last,
    dp_wchk_en,
    dp_wchk_data,
    dp_ecc_wb_rd_en,
    dp_ecc_wb_rd_buf,
    dp_ecc_wb_rd_beat,
    ecc_wb_rd_data,
    dp_fill_valid,
    dp_fill_line,
    dp_fill_beat,
    dp_fill_data,
    dp_fill_err,
    dp_scrub_rd_done,
    dp_scrub_rd_ce,
    dp_scrub_rd_ue,
    dp_scrub_wb_done
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ard_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LINE_W = ARD_ECC_LINE_W;
  localparam IDX_W = ARD_ECC_REQ_IDX_W;
  localparam WB_W = ARD_ECC_WB_W;
  localparam CHKQ_W = ARD_ECC_CHK_W + ARD_LADDR_W + ARD_PORT_W;
  localparam PAYLOAD_W = ARD_RBL_W;

  input clk;
  input rst_n;

  // Settings
  input csr_ecc_en;
  input csr_bl32;
  input csr_ecc_flush;
  input [3:0] csr_ecc_drain_after;
  input csr_scrub_en;
  input csr_scrub_init;
  input [26:0] csr_scrub_start;
  input [26:0] csr_scrub_end;
  input [23:0] csr_scrub_interval;
  input [ARD_ADDR_W:0] map_data_limit;
  input seq_running;
  output ecc_flush_busy;
  output ecc_dirty;
  output ecc_wb_drain;
  output scrub_init_busy;
  output scrub_init_done;

  // Line lookup for queue entries
  input txq_ecc_req_valid;
  input txq_ecc_req_wr;
  input [IDX_W-1:0] txq_ecc_req_idx;
  input [ARD_LADDR_W-1:0] txq_ecc_req_laddr;
  input txq_ecc_req_rt;
  input [ARD_PORT_W-1:0] txq_ecc_req_port;
  output ecc_rsp_valid;
  output ecc_rsp_wr;
  output [IDX_W-1:0] ecc_rsp_idx;
  output ecc_rsp_ok;
  output ecc_rsp_ready;
  output [LINE_W-1:0] ecc_rsp_line;
  output [ARD_ECC_LINES-1:0] ecc_line_full;

  // Internal requests toward the insert arbiter
  output ecc_ird_valid;
  output [ARD_TAG_W-1:0] ecc_ird_tag;
  output [ARD_LADDR_W-1:0] ecc_ird_laddr;
  output ecc_ird_eline;
  output [ARD_CLASS_W-1:0] ecc_ird_class;
  output ecc_ird_rsv;
  input qos_ird_ready;
  output ecc_iwr_valid;
  output [ARD_WSRC_W-1:0] ecc_iwr_src;
  output [ARD_WBL_W-1:0] ecc_iwr_buf;
  output [ARD_MASK_W-1:0] ecc_iwr_mask;
  output [ARD_LADDR_W-1:0] ecc_iwr_laddr;
  output ecc_iwr_eline;
  output [ARD_CLASS_W-1:0] ecc_iwr_class;
  output ecc_iwr_rsv;
  input qos_iwr_ready;

  // Writes seen at insert, for the scrubber
  input txq_wr_ins_valid;
  input [ARD_LADDR_W-1:0] txq_wr_ins_laddr;
  output scrub_wb_stale;
  input txq_scrub_wb_drop;

  // Column issue
  input bnk_col_issue_valid;
  input bnk_col_issue_wr;
  input [ARD_RQ_W-1:0] bnk_col_issue_idx;
  input bnk_wr_issue_valid;
  input [ARD_WBL_W-1:0] bnk_wr_issue_wbl;
  input [ARD_WSRC_W-1:0] col_wsrc;

  // Check bytes toward the read path
  output ecc_chk_valid;
  output [ARD_ECC_CHK_W-1:0] ecc_chk_data;
  output [ARD_LADDR_W-1:0] ecc_chk_laddr;
  output [ARD_PORT_W-1:0] ecc_chk_port;
  input dp_chk_pop;

  // Check bytes from the write path
  input dp_wchk_valid;
  input [ARD_BEAT_W-1:0] dp_wchk_beat;
  input dp_wchk_last;
  input [1:0] dp_wchk_en;
  input [15:0] dp_wchk_data;

  // Write-back data
  input dp_ecc_wb_rd_en;
  input [WB_W-1:0] dp_ecc_wb_rd_buf;
  input [ARD_BEAT_W-1:0] dp_ecc_wb_rd_beat;
  output [ARD_DATA_W-1:0] ecc_wb_rd_data;

  // Fill data
  input dp_fill_valid;
  input [LINE_W-1:0] dp_fill_line;
  input [ARD_BEAT_W-1:0] dp_fill_beat;
  input [ARD_DATA_W-1:0] dp_fill_data;
  input dp_fill_err;

  // Scrub results
  input dp_scrub_rd_done;
  input [7:0] dp_scrub_rd_ce;
  input [7:0] dp_scrub_rd_ue;
  input dp_scrub_wb_done;

  wire fill_req_valid;
  wire [LINE_W-1:0] fill_req_line;
  wire [ARD_LADDR_W-1:0] fill_req_laddr;
  wire fill_req_rt;
  wire fill_req_ready;
  wire wb_req_valid;
  wire [WB_W-1:0] wb_req_buf;
  wire [ARD_LADDR_W-1:0] wb_req_laddr;
  wire [ARD_MASK_W-1:0] wb_req_mask;
  wire wb_req_rt;
  wire wb_req_ready;

  wire scrub_req_valid;
  wire scrub_req_write;
  wire [ARD_LADDR_W-1:0] scrub_req_laddr;
  wire [ARD_MASK_W-1:0] scrub_req_mask;
  wire [ARD_WSRC_W-1:0] scrub_req_src;
  wire scrub_req_ready;

  wire chk_push;
  wire [ARD_ECC_CHK_W-1:0] chk_push_data;
  wire [ARD_LADDR_W-1:0] chk_push_laddr;
  wire [ARD_PORT_W-1:0] chk_push_port;
  wire [CHKQ_W-1:0] chk_head;
  /* verilator lint_off UNUSEDSIGNAL */
  // Overflow is checked by the bound checker, the read tag FIFO has the same depth.
  wire chk_full;
  /* verilator lint_on UNUSEDSIGNAL */

  reg fill_valid_q;
  reg [LINE_W-1:0] fill_line_q;
  reg [ARD_LADDR_W-1:0] fill_laddr_q;
  reg fill_rt_q;
  reg wb_valid_q;
  reg [WB_W-1:0] wb_buf_q;
  reg [ARD_MASK_W-1:0] wb_mask_q;
  reg [ARD_LADDR_W-1:0] wb_laddr_q;
  reg wb_rt_q;
  wire scrub_rd;
  wire scrub_wr;

  // Cache
  ard_ecc_cache u_cache (
      .clk                (clk),
      .rst_n              (rst_n),
      .csr_ecc_en         (csr_ecc_en),
      .csr_bl32           (csr_bl32),
      .csr_ecc_flush      (csr_ecc_flush),
      .csr_ecc_drain_after(csr_ecc_drain_after),
      .txq_ecc_req_valid  (txq_ecc_req_valid),
      .txq_ecc_req_wr     (txq_ecc_req_wr),
      .txq_ecc_req_idx    (txq_ecc_req_idx),
      .txq_ecc_req_laddr  (txq_ecc_req_laddr),
      .txq_ecc_req_rt     (txq_ecc_req_rt),
      .txq_ecc_req_port   (txq_ecc_req_port),
      .ecc_rsp_valid      (ecc_rsp_valid),
      .ecc_rsp_wr         (ecc_rsp_wr),
      .ecc_rsp_idx        (ecc_rsp_idx),
      .ecc_rsp_ok         (ecc_rsp_ok),
      .ecc_rsp_ready      (ecc_rsp_ready),
      .ecc_rsp_line       (ecc_rsp_line),
      .ecc_line_full      (ecc_line_full),
      .bnk_col_issue_valid(bnk_col_issue_valid),
      .bnk_col_issue_wr   (bnk_col_issue_wr),
      .bnk_col_issue_idx  (bnk_col_issue_idx),
      .bnk_wr_issue_valid (bnk_wr_issue_valid),
      .bnk_wr_issue_wbl   (bnk_wr_issue_wbl),
      .col_wsrc           (col_wsrc),
      .chk_push           (chk_push),
      .chk_push_data      (chk_push_data),
      .chk_push_laddr     (chk_push_laddr),
      .chk_push_port      (chk_push_port),
      .dp_wchk_valid      (dp_wchk_valid),
      .dp_wchk_beat       (dp_wchk_beat),
      .dp_wchk_last       (dp_wchk_last),
      .dp_wchk_en         (dp_wchk_en),
      .dp_wchk_data       (dp_wchk_data),
      .dp_ecc_wb_rd_en    (dp_ecc_wb_rd_en),
      .dp_ecc_wb_rd_buf   (dp_ecc_wb_rd_buf),
      .dp_ecc_wb_rd_beat  (dp_ecc_wb_rd_beat),
      .ecc_wb_rd_data     (ecc_wb_rd_data),
      .dp_fill_valid      (dp_fill_valid),
      .dp_fill_line       (dp_fill_line),
      .dp_fill_beat       (dp_fill_beat),
      .dp_fill_data       (dp_fill_data),
      .dp_fill_err        (dp_fill_err),
      .fill_req_valid     (fill_req_valid),
      .fill_req_line      (fill_req_line),
      .fill_req_laddr     (fill_req_laddr),
      .fill_req_rt        (fill_req_rt),
      .fill_req_ready     (fill_req_ready),
      .wb_req_valid       (wb_req_valid),
      .wb_req_buf         (wb_req_buf),
      .wb_req_laddr       (wb_req_laddr),
      .wb_req_mask        (wb_req_mask),
      .wb_req_rt          (wb_req_rt),
      .wb_req_ready       (wb_req_ready),
      .ecc_flush_busy     (ecc_flush_busy),
      .ecc_dirty          (ecc_dirty),
      .ecc_wb_drain       (ecc_wb_drain)
  );

  // Check bytes in read command order
  ard_ecc_chkq #(
      .WIDTH(CHKQ_W),
      .DEPTH(ARD_ECC_CHKQ_N),
      .PTR_W(ARD_ECC_CHKQ_W)
  ) u_chkq (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (!csr_ecc_en),
      .push      (chk_push),
      .push_data ({chk_push_data, chk_push_laddr, chk_push_port}),
      .pop       (dp_chk_pop),
      .head_valid(ecc_chk_valid),
      .head_data (chk_head),
      .full      (chk_full)
  );

  assign ecc_chk_data = chk_head[CHKQ_W-1-:ARD_ECC_CHK_W];
  assign ecc_chk_laddr = chk_head[ARD_PORT_W+:ARD_LADDR_W];
  assign ecc_chk_port = chk_head[ARD_PORT_W-1:0];

  // Scrubber and memory initializer
  ard_ecc_scrub u_scrub (
      .clk               (clk),
      .rst_n             (rst_n),
      .csr_ecc_en        (csr_ecc_en),
      .csr_bl32          (csr_bl32),
      .csr_scrub_en      (csr_scrub_en),
      .csr_scrub_init    (csr_scrub_init),
      .csr_scrub_start   (csr_scrub_start),
      .csr_scrub_end     (csr_scrub_end),
      .csr_scrub_interval(csr_scrub_interval),
      .map_data_limit    (map_data_limit),
      .seq_running       (seq_running),
      .scrub_init_busy   (scrub_init_busy),
      .scrub_init_done   (scrub_init_done),
      .scrub_req_valid   (scrub_req_valid),
      .scrub_req_write   (scrub_req_write),
      .scrub_req_laddr   (scrub_req_laddr),
      .scrub_req_mask    (scrub_req_mask),
      .scrub_req_src     (scrub_req_src),
      .scrub_req_ready   (scrub_req_ready),
      .txq_wr_ins_valid  (txq_wr_ins_valid),
      .txq_wr_ins_laddr  (txq_wr_ins_laddr),
      .scrub_wb_stale    (scrub_wb_stale),
      .dp_scrub_rd_done  (dp_scrub_rd_done),
      .dp_scrub_rd_ce    (dp_scrub_rd_ce),
      .dp_scrub_rd_ue    (dp_scrub_rd_ue),
      .dp_scrub_wb_done  (dp_scrub_wb_done),
      .txq_scrub_wb_drop (txq_scrub_wb_drop)
  );

  // Hold fills and write-backs until the arbiter takes them
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_valid_q <= 1'b0;
      fill_line_q <= {LINE_W{1'b0}};
      fill_laddr_q <= {ARD_LADDR_W{1'b0}};
      fill_rt_q <= 1'b0;
      wb_valid_q <= 1'b0;
      wb_buf_q <= {WB_W{1'b0}};
      wb_mask_q <= {ARD_MASK_W{1'b0}};
      wb_laddr_q <= {ARD_LADDR_W{1'b0}};
      wb_rt_q <= 1'b0;
    end else if (!csr_ecc_en) begin
      fill_valid_q <= 1'b0;
      wb_valid_q <= 1'b0;
    end else begin
      if (fill_req_ready) begin
        fill_valid_q <= 1'b1;
        fill_line_q <= fill_req_line;
        fill_laddr_q <= fill_req_laddr;
        fill_rt_q <= fill_req_rt;
      end else if (qos_ird_ready) begin
        fill_valid_q <= 1'b0;
      end
      if (wb_req_ready) begin
        wb_valid_q <= 1'b1;
        wb_buf_q <= wb_req_buf;
        wb_mask_q <= wb_req_mask;
        wb_laddr_q <= wb_req_laddr;
        wb_rt_q <= wb_req_rt;
      end else if (qos_iwr_ready) begin
        wb_valid_q <= 1'b0;
      end
    end
  end

  assign fill_req_ready = fill_req_valid && (!fill_valid_q || qos_ird_ready);
  assign wb_req_ready = wb_req_valid && (!wb_valid_q || qos_iwr_ready);

  // Offer a scrub access only behind every fill and write-back
  // The scrub request comes straight from the scrubber, which holds it, so a fill or write-back that
  // arrives later is offered first and never waits behind a scrub access short of queue entries.
  assign scrub_rd = csr_ecc_en && !fill_valid_q && scrub_req_valid && !scrub_req_write;
  assign scrub_wr = csr_ecc_en && !wb_valid_q && scrub_req_valid && scrub_req_write;
  assign scrub_req_ready = (scrub_rd && qos_ird_ready) || (scrub_wr && qos_iwr_ready);

  // Select the internal requests
  assign ecc_ird_valid = fill_valid_q || scrub_rd;
  assign ecc_ird_tag = fill_valid_q ? {ARD_TAG_ECCFILL, {(PAYLOAD_W - LINE_W) {1'b0}}, fill_line_q} :
      {ARD_TAG_INTERNAL, 1'b1, {(PAYLOAD_W - 1) {1'b0}}};
  assign ecc_ird_laddr = fill_valid_q ? fill_laddr_q : scrub_req_laddr;
  assign ecc_ird_eline = fill_valid_q;
  assign ecc_ird_class = (fill_valid_q && fill_rt_q) ? ARD_CLASS_RT : ARD_CLASS_BE;
  assign ecc_ird_rsv = fill_valid_q;

  assign ecc_iwr_valid = wb_valid_q || scrub_wr;
  assign ecc_iwr_src = wb_valid_q ? ARD_WSRC_ECCWB : scrub_req_src;
  assign ecc_iwr_buf = wb_valid_q ? {{(ARD_WBL_W - WB_W) {1'b0}}, wb_buf_q} : {ARD_WBL_W{1'b0}};
  assign ecc_iwr_mask = wb_valid_q ? wb_mask_q : scrub_req_mask;
  assign ecc_iwr_laddr = wb_valid_q ? wb_laddr_q : scrub_req_laddr;
  assign ecc_iwr_eline = wb_valid_q;
  // Queue write-backs as low-latency writes, so a drain takes them ahead of best-effort writes
  assign ecc_iwr_class = wb_valid_q ? (wb_rt_q ? ARD_CLASS_RT : ARD_CLASS_LL) : ARD_CLASS_BE;
  assign ecc_iwr_rsv = wb_valid_q;

endmodule
