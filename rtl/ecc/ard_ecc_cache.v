// ECC check-byte cache

module ard_ecc_cache (
    clk,
    rst_n,
    csr_ecc_en,
    csr_bl32,
    csr_ecc_flush,
    csr_ecc_drain_after,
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
    bnk_col_issue_valid,
    bnk_col_issue_wr,
    bnk_col_issue_idx,
    bnk_wr_issue_valid,
    bnk_wr_issue_wbl,
    col_wsrc,
    chk_push,
    chk_push_data,
    chk_push_laddr,
    chk_push_port,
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
    fill_req_valid,
    fill_req_line,
    fill_req_laddr,
    fill_req_rt,
    fill_req_ready,
    wb_req_valid,
    wb_req_buf,
    wb_req_laddr,
    wb_req_mask,
    wb_req_rt,
    wb_req_ready,
    ecc_flush_busy,
    ecc_dirty,
    ecc_wb_drain
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ard_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LINES = ARD_ECC_LINES;
  localparam LINE_W = ARD_ECC_LINE_W;
  localparam LBYTES = ARD_ECC_LINE_BYTES;
  localparam LBITS = LBYTES * 8;
  localparam OFS_W = ARD_ECC_OFS_W;
  localparam TAG_W = ARD_ECC_TAG_W;
  localparam PIN_W = ARD_ECC_PIN_W;
  localparam IDX_W = ARD_ECC_REQ_IDX_W;
  localparam WB_N = ARD_ECC_WB_N;
  localparam WB_W = ARD_ECC_WB_W;

  input clk;
  input rst_n;
  input csr_ecc_en;
  input csr_bl32;
  input csr_ecc_flush;
  input [3:0] csr_ecc_drain_after;

  // Lookup requests from the queues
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
  output reg [LINES-1:0] ecc_line_full;

  // Column issue
  input bnk_col_issue_valid;
  input bnk_col_issue_wr;
  input [ARD_RQ_W-1:0] bnk_col_issue_idx;
  input bnk_wr_issue_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the write-back buffer index is carried in the line field of an ECC write-back.
  input [ARD_WBL_W-1:0] bnk_wr_issue_wbl;
  /* verilator lint_on UNUSEDSIGNAL */
  input [ARD_WSRC_W-1:0] col_wsrc;

  // Check bytes captured at RD issue
  output reg chk_push;
  output reg [ARD_ECC_CHK_W-1:0] chk_push_data;
  output reg [ARD_LADDR_W-1:0] chk_push_laddr;
  output reg [ARD_PORT_W-1:0] chk_push_port;

  // Check bytes of issued writes
  input dp_wchk_valid;
  input [ARD_BEAT_W-1:0] dp_wchk_beat;
  input dp_wchk_last;
  input [1:0] dp_wchk_en;
  input [15:0] dp_wchk_data;

  // Write-back buffer read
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

  // Internal requests
  output fill_req_valid;
  output reg [LINE_W-1:0] fill_req_line;
  output reg [ARD_LADDR_W-1:0] fill_req_laddr;
  output reg fill_req_rt;
  input fill_req_ready;
  output wb_req_valid;
  output [WB_W-1:0] wb_req_buf;
  output [ARD_LADDR_W-1:0] wb_req_laddr;
  output [ARD_MASK_W-1:0] wb_req_mask;
  output wb_req_rt;
  input wb_req_ready;

  output reg ecc_flush_busy;
  output reg ecc_dirty;
  output ecc_wb_drain;

  // Line state
  reg [LINES-1:0] line_valid_q;
  reg [TAG_W-1:0] line_tag_q[0:LINES-1];
  wire [LBITS-1:0] line_chk_q[0:LINES-1];
  wire [LBYTES-1:0] line_cvalid_q[0:LINES-1];
  wire [LBYTES-1:0] line_dirty_q[0:LINES-1];
  wire [LINES-1:0] line_full_d;
  reg [PIN_W-1:0] pin_gen_q[0:LINES-1];
  reg [PIN_W-1:0] pin_rt_q[0:LINES-1];
  reg [LINES-1:0] fill_pend_q;
  reg [LINES-1:0] fill_sent_q;
  reg [LINES-1:0] fill_rt_q;
  reg [LINES-1:0] fill_err_q;
  reg [LINES-1:0] wb_pend_q;
  reg [LINE_W-1:0] vptr_q;
  reg flush_q;
  reg flush_turn_q;

  // Write-back buffers
  wire [WB_N-1:0] wbb_busy_q;

  // Entry lines and issued writes
  wire rdi_pinned;
  wire [LINE_W-1:0] rdi_line;
  wire [OFS_W-1:0] rdi_ofs;
  wire [ARD_LADDR_W-1:0] rdi_laddr;
  wire [ARD_PORT_W-1:0] rdi_port;
  wire wrq_empty;
  wire [LINE_W-1:0] wrq_head_line;
  wire [OFS_W-1:0] wrq_head_ofs;

  // Line summary
  reg [LINES-1:0] line_gen;
  reg [LINES-1:0] line_pinned;
  wire [LINES-1:0] line_dirty_any;
  reg [LINES-1:0] line_taken;
  reg [LINES-1:0] line_idle;
  reg [LINES*TAG_W-1:0] line_tag_flat;
  reg [LINES*LBYTES-1:0] line_cvalid_flat;

  // Lookup
  reg [LINES-1:0] touch_q;
  reg [LINES-1:0] alloc_q;
  wire s1_wr;
  wire [IDX_W-1:0] s1_idx;
  wire [ARD_LADDR_W-1:0] s1_laddr;
  wire s1_rt;
  wire [ARD_PORT_W-1:0] s1_port;
  wire [TAG_W-1:0] s1_tag;
  wire [OFS_W-1:0] s2_ofs;
  wire [LINE_W-1:0] wb_line;
  wire [WB_W-1:0] wb_buf;
  wire op_pin;
  wire op_alloc;
  wire op_wb;
  wire op_inval;
  wire op_fill;
  wire [LINE_W-1:0] op_line;
  wire [LINE_W-1:0] op_pin_line;
  wire rsp_ok;

  // Event decode
  wire rdi_valid;
  wire wri_ecc_wb;
  wire [WB_W-1:0] wri_buf;
  wire [LINE_W-1:0] wri_wb_line;
  wire wchk_pop;
  wire fill_last;
  wire fill_any_err;
  wire wb_rd_last;
  wire [LBITS+ARD_ECC_CHK_W-1:0] rdi_line_chk;
  reg [LINE_W-1:0] fill_pick;
  reg [LINES-1:0] fill_cand;
  reg [LINES-1:0] fill_cand_rt;
  reg fill_pick_any;

  // Next state
  reg [PIN_W-1:0] pin_gen_d[0:LINES-1];
  reg [PIN_W-1:0] pin_rt_d[0:LINES-1];
  reg [LINES-1:0] valid_d;
  reg [LINES-1:0] alloc_line_hot;
  reg [LINES-1:0] pin_line_hot;
  reg [PIN_W-1:0] pin_gen_left;
  reg [PIN_W-1:0] pin_rt_left;
  reg [LINES-1:0] wb_line_hot;
  reg [LINES-1:0] fill_line_hot;
  reg [LINES-1:0] wchk_line_hot;
  reg [LINES-1:0] rdi_line_hot;
  wire rdi_rt;
  reg [OFS_W-1:0] wchk_byte;
  reg [OFS_W-1:0] wchk_byte_odd;
  reg [LBYTES-1:0] wchk_mask;

  integer i;

  genvar g;

  `include "ard_line_fn.vh"

  // Summarize line state
  always @(*) begin
    for (i = 0; i < LINES; i = i + 1) begin
      line_gen[i] = |pin_gen_q[i];
      line_pinned[i] = line_gen[i] || (|pin_rt_q[i]);
      line_taken[i] = line_gen[i] || line_dirty_any[i] || wb_pend_q[i];
      line_idle[i] = !line_pinned[i] && !fill_pend_q[i] && !wb_pend_q[i];
      line_tag_flat[i*TAG_W+:TAG_W] = line_tag_q[i];
      line_cvalid_flat[i*LBYTES+:LBYTES] = line_cvalid_q[i];
    end
  end

  // Look up lines in two stages
  ard_ecc_cache_look u_look (
      .clk              (clk),
      .rst_n            (rst_n),
      .csr_ecc_en       (csr_ecc_en),
      .csr_bl32         (csr_bl32),
      .txq_ecc_req_valid(txq_ecc_req_valid),
      .txq_ecc_req_wr   (txq_ecc_req_wr),
      .txq_ecc_req_idx  (txq_ecc_req_idx),
      .txq_ecc_req_laddr(txq_ecc_req_laddr),
      .txq_ecc_req_rt   (txq_ecc_req_rt),
      .txq_ecc_req_port (txq_ecc_req_port),
      .csr_ecc_drain_after(csr_ecc_drain_after),
      .wb_issue         (wri_ecc_wb),
      .flush_q          (flush_q),
      .flush_turn_q     (flush_turn_q),
      .line_valid_q     (line_valid_q),
      .line_tag_flat    (line_tag_flat),
      .line_cvalid_flat (line_cvalid_flat),
      .line_dirty_any   (line_dirty_any),
      .line_idle        (line_idle),
      .line_taken       (line_taken),
      .fill_pend_q      (fill_pend_q),
      .vptr_q           (vptr_q),
      .touch_q          (touch_q),
      .alloc_q          (alloc_q),
      .wbb_busy_q       (wbb_busy_q),
      .wb_pend_any      (|wb_pend_q),
      .s1_wr            (s1_wr),
      .s1_idx           (s1_idx),
      .s1_laddr         (s1_laddr),
      .s1_rt            (s1_rt),
      .s1_port          (s1_port),
      .s1_tag           (s1_tag),
      .s2_ofs           (s2_ofs),
      .wb_line          (wb_line),
      .wb_buf           (wb_buf),
      .op_pin           (op_pin),
      .op_alloc         (op_alloc),
      .op_wb            (op_wb),
      .op_inval         (op_inval),
      .op_fill          (op_fill),
      .op_line          (op_line),
      .op_pin_line      (op_pin_line),
      .rsp_ok           (rsp_ok),
      .ecc_rsp_valid    (ecc_rsp_valid),
      .ecc_rsp_wr       (ecc_rsp_wr),
      .ecc_rsp_idx      (ecc_rsp_idx),
      .ecc_rsp_ok       (ecc_rsp_ok),
      .ecc_rsp_ready    (ecc_rsp_ready),
      .ecc_rsp_line     (ecc_rsp_line),
      .ecc_wb_drain     (ecc_wb_drain)
  );

  // Decode issue and data-path events
  assign fill_last = csr_ecc_en && dp_fill_valid && (dp_fill_beat == (csr_bl32 ? 2'd3 : 2'd1));
  assign fill_any_err = dp_fill_err || fill_err_q[dp_fill_line];
  assign wb_rd_last = csr_ecc_en && dp_ecc_wb_rd_en && (dp_ecc_wb_rd_beat == (csr_bl32 ? 2'd3 : 2'd1));

  // Tell whether a pin count is zero after one optional pin and two optional unpins
  function automatic zero_after;
    input [PIN_W-1:0] count;
    input pin;
    input unpin_a;
    input unpin_b;
    reg both;
    reg one;
    reg none;
    begin
      both = unpin_a && unpin_b;
      one = unpin_a ^ unpin_b;
      none = !unpin_a && !unpin_b;
      zero_after = ((count == {PIN_W{1'b0}}) && (pin ? one : none)) ||
          ((count == {{(PIN_W - 1) {1'b0}}, 1'b1}) && (pin ? both : one)) ||
          ((count == {{(PIN_W - 2) {1'b0}}, 2'd2}) && !pin && both);
    end
  endfunction

  // Decode this cycle's write check bytes once for every line
  // An access starts on an even check byte, so the second byte of a beat only sets bit 0.
  always @(*) begin
    wchk_byte = wrq_head_ofs + {3'b000, dp_wchk_beat, 1'b0};
    wchk_byte_odd = {wchk_byte[OFS_W-1:1], 1'b1};
    wchk_mask = {LBYTES{1'b0}};
    wchk_mask[wchk_byte] = dp_wchk_en[0];
    wchk_mask[wchk_byte_odd] = dp_wchk_en[1];
  end

  // Find the lines that this cycle's write check bytes and read issue touch
  always @(*) begin
    for (i = 0; i < LINES; i = i + 1) begin
      wchk_line_hot[i] = csr_ecc_en && dp_wchk_valid && !wrq_empty && wrq_head_line == i[LINE_W-1:0];
      rdi_line_hot[i] = rdi_valid && rdi_pinned && rdi_line == i[LINE_W-1:0];
    end
  end

  // Compute line next state
  always @(*) begin
    for (i = 0; i < LINES; i = i + 1) begin
      alloc_line_hot[i] = op_alloc && op_line == i[LINE_W-1:0];
      wb_line_hot[i] = op_wb && op_line == i[LINE_W-1:0];
      fill_line_hot[i] = csr_ecc_en && dp_fill_valid && dp_fill_line == i[LINE_W-1:0];
      valid_d[i] = line_valid_q[i];

      // Unpin first and add the late pin last
      pin_line_hot[i] = op_pin && op_pin_line == i[LINE_W-1:0];
      pin_gen_left = pin_gen_q[i] - {{(PIN_W - 1) {1'b0}}, rdi_line_hot[i] && !rdi_rt} -
          {{(PIN_W - 1) {1'b0}}, wchk_pop && wrq_head_line == i[LINE_W-1:0]};
      pin_rt_left = pin_rt_q[i] - {{(PIN_W - 1) {1'b0}}, rdi_line_hot[i] && rdi_rt};
      pin_gen_d[i] = (pin_line_hot[i] && !s1_rt) ? pin_gen_left + 1'b1 : pin_gen_left;
      pin_rt_d[i] = (pin_line_hot[i] && s1_rt) ? pin_rt_left + 1'b1 : pin_rt_left;

      // Allocation and flush invalidation
      if (alloc_line_hot[i]) begin
        valid_d[i] = 1'b1;
      end
      if (op_inval && op_line == i[LINE_W-1:0]) begin
        valid_d[i] = 1'b0;
      end

      // Free a written-back line only if it is unpinned and still clean
      // The counts after this cycle are judged from the small registered values and this cycle's pins
      // and unpins, which keeps the pin arithmetic off the valid path.
      if (wri_ecc_wb && wri_wb_line == i[LINE_W-1:0] && !line_dirty_any[i] &&
          !(wchk_line_hot[i] && (|wchk_mask)) &&
          zero_after(pin_gen_q[i], pin_line_hot[i] && !s1_rt,
                     rdi_line_hot[i] && !rdi_rt, wchk_pop && wrq_head_line == i[LINE_W-1:0]) &&
          zero_after(pin_rt_q[i], pin_line_hot[i] && s1_rt,
                     rdi_line_hot[i] && rdi_rt, 1'b0)) begin
        valid_d[i] = 1'b0;
      end
    end
  end

  // Pick the internal requests to offer, fills of real-time reads first
  always @(*) begin
    fill_cand = fill_pend_q & ~fill_sent_q;
    fill_cand_rt = fill_cand & fill_rt_q;
    fill_pick_any = |fill_cand;
    fill_pick = encode(lowest((|fill_cand_rt) ? fill_cand_rt : fill_cand));
  end

  // Offer fills
  assign fill_req_valid = fill_pick_any;

  always @(*) begin
    fill_req_line = fill_pick;
    fill_req_laddr = {line_tag_q[fill_pick], 3'b000};
    fill_req_rt = fill_rt_q[fill_pick];
  end

  // Empty every line, at reset and while ECC is off
  task clear_lines;
    integer n;
    begin
      line_valid_q <= {LINES{1'b0}};
      fill_pend_q <= {LINES{1'b0}};
      fill_sent_q <= {LINES{1'b0}};
      fill_rt_q <= {LINES{1'b0}};
      fill_err_q <= {LINES{1'b0}};
      wb_pend_q <= {LINES{1'b0}};
      ecc_line_full <= {LINES{1'b0}};
      touch_q <= {LINES{1'b0}};
      alloc_q <= {LINES{1'b0}};
      for (n = 0; n < LINES; n = n + 1) begin
        pin_gen_q[n] <= {PIN_W{1'b0}};
        pin_rt_q[n] <= {PIN_W{1'b0}};
      end
    end
  endtask

  // Update line state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_lines;
      vptr_q <= {LINE_W{1'b0}};
      for (i = 0; i < LINES; i = i + 1) begin
        line_tag_q[i] <= {TAG_W{1'b0}};
      end
    end else if (!csr_ecc_en) begin
      clear_lines;
    end else begin
      line_valid_q <= valid_d;
      for (i = 0; i < LINES; i = i + 1) begin
        pin_gen_q[i] <= pin_gen_d[i];
        pin_rt_q[i] <= pin_rt_d[i];
        ecc_line_full[i] <= valid_d[i] && line_full_d[i];
        if (op_alloc && op_line == i[LINE_W-1:0]) begin
          line_tag_q[i] <= s1_tag;
        end

        // Track fills
        if (fill_last && dp_fill_line == i[LINE_W-1:0]) begin
          fill_sent_q[i] <= 1'b0;
          fill_err_q[i] <= 1'b0;
          if (!fill_any_err) begin
            fill_pend_q[i] <= 1'b0;
            fill_rt_q[i] <= 1'b0;
          end
        end else begin
          if (dp_fill_valid && dp_fill_err && dp_fill_line == i[LINE_W-1:0]) begin
            fill_err_q[i] <= 1'b1;
          end
          if (fill_req_valid && fill_req_ready && fill_pick == i[LINE_W-1:0]) begin
            fill_sent_q[i] <= 1'b1;
          end
          if (op_fill && op_line == i[LINE_W-1:0]) begin
            fill_pend_q[i] <= 1'b1;
          end
          if (pin_line_hot[i] && s1_rt && !s1_wr) begin
            fill_rt_q[i] <= fill_pend_q[i] || op_fill;
          end
        end

        // Track write-backs
        if (op_wb && op_line == i[LINE_W-1:0]) begin
          wb_pend_q[i] <= 1'b1;
        end else if (wri_ecc_wb && wri_wb_line == i[LINE_W-1:0]) begin
          wb_pend_q[i] <= 1'b0;
        end
      end

      // Remember the line this cycle's operation changed
      touch_q <= {LINES{1'b0}};
      alloc_q <= {LINES{1'b0}};
      if (op_alloc) begin
        alloc_q[op_line] <= 1'b1;
      end
      if (op_alloc || op_wb || op_inval) begin
        touch_q[op_line] <= 1'b1;
        vptr_q <= op_line + 1'b1;
      end
    end
  end

  // Keep each line's check bytes and their valid and dirty flags
  generate
    for (g = 0; g < LINES; g = g + 1) begin : g_line
      ard_ecc_cache_line u_line (
          .clk           (clk),
          .rst_n         (rst_n),
          .csr_ecc_en    (csr_ecc_en),
          .csr_bl32      (csr_bl32),
          .line_alloc    (alloc_line_hot[g]),
          .line_clean    (wb_line_hot[g]),
          .fill_hit      (fill_line_hot[g]),
          .fill_done     (fill_last && !fill_any_err),
          .dp_fill_beat  (dp_fill_beat),
          .dp_fill_data  (dp_fill_data),
          .wchk_hit      (wchk_line_hot[g]),
          .wchk_byte     (wchk_byte),
          .wchk_byte_odd (wchk_byte_odd),
          .wchk_en       (dp_wchk_en),
          .wchk_data     (dp_wchk_data),
          .wchk_mask     (wchk_mask),
          .line_chk_q    (line_chk_q[g]),
          .line_cvalid_q (line_cvalid_q[g]),
          .line_dirty_q  (line_dirty_q[g]),
          .line_dirty_any(line_dirty_any[g]),
          .line_full_d   (line_full_d[g])
      );
    end
  endgenerate

  // Capture a read's check bytes at its RD issue
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_push <= 1'b0;
    end else begin
      chk_push <= rdi_valid;
    end
  end

  // Pad the line so the selection never runs past its end
  assign rdi_line_chk = {{ARD_ECC_CHK_W{1'b0}}, line_chk_q[rdi_line]};

  always @(posedge clk) begin
    chk_push_data <= rdi_line_chk[{1'b0, rdi_ofs, 3'b000}+:ARD_ECC_CHK_W];
    chk_push_laddr <= rdi_laddr;
    chk_push_port <= rdi_port;
  end

  // Keep each entry's line and queue issued writes
  ard_ecc_cache_ent u_ent (
      .clk                (clk),
      .rst_n              (rst_n),
      .csr_ecc_en         (csr_ecc_en),
      .ent_grant          (rsp_ok),
      .ent_wr             (s1_wr),
      .ent_idx            (s1_idx),
      .ent_line           (op_line),
      .ent_ofs            (s2_ofs),
      .ent_rt             (s1_rt),
      .ent_laddr          (s1_laddr),
      .ent_port           (s1_port),
      .bnk_col_issue_valid(bnk_col_issue_valid),
      .bnk_col_issue_wr   (bnk_col_issue_wr),
      .bnk_col_issue_idx  (bnk_col_issue_idx),
      .bnk_wr_issue_valid (bnk_wr_issue_valid),
      .bnk_wr_issue_wbl   (bnk_wr_issue_wbl),
      .col_wsrc           (col_wsrc),
      .dp_wchk_valid      (dp_wchk_valid),
      .dp_wchk_last       (dp_wchk_last),
      .rdi_valid          (rdi_valid),
      .rdi_pinned         (rdi_pinned),
      .rdi_rt             (rdi_rt),
      .rdi_line           (rdi_line),
      .rdi_ofs            (rdi_ofs),
      .rdi_laddr          (rdi_laddr),
      .rdi_port           (rdi_port),
      .wri_ecc_wb         (wri_ecc_wb),
      .wri_buf            (wri_buf),
      .wrq_empty          (wrq_empty),
      .wrq_head_line      (wrq_head_line),
      .wrq_head_ofs       (wrq_head_ofs),
      .wchk_pop           (wchk_pop)
  );

  // Copy lines into write-back buffers and hand them out
  ard_ecc_cache_wbb u_wbb (
      .clk              (clk),
      .rst_n            (rst_n),
      .csr_ecc_en       (csr_ecc_en),
      .wb_copy          (op_wb),
      .wb_copy_buf      (wb_buf),
      .wb_copy_rt       (s1_rt),
      .wb_copy_line     (wb_line),
      .wb_copy_laddr    ({line_tag_q[wb_line], 3'b000}),
      .wb_copy_mask     (line_dirty_q[wb_line]),
      .wb_copy_data     (line_chk_q[wb_line]),
      .wbb_busy_q       (wbb_busy_q),
      .wb_req_valid     (wb_req_valid),
      .wb_req_buf       (wb_req_buf),
      .wb_req_laddr     (wb_req_laddr),
      .wb_req_mask      (wb_req_mask),
      .wb_req_rt        (wb_req_rt),
      .wb_req_ready     (wb_req_ready),
      .wb_rd_last       (wb_rd_last),
      .dp_ecc_wb_rd_buf (dp_ecc_wb_rd_buf),
      .dp_ecc_wb_rd_beat(dp_ecc_wb_rd_beat),
      .ecc_wb_rd_data   (ecc_wb_rd_data),
      .wri_buf          (wri_buf),
      .wri_wb_line      (wri_wb_line)
  );

  // Flush every idle line
  // A flush takes every other lookup slot while requests keep coming, and refuses their lookups
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_q <= 1'b0;
      flush_turn_q <= 1'b0;
      ecc_flush_busy <= 1'b0;
      ecc_dirty <= 1'b0;
    end else begin
      flush_turn_q <= flush_q && !flush_turn_q;
      if (csr_ecc_flush && csr_ecc_en) begin
        flush_q <= 1'b1;
      end else if (!(|(line_valid_q & line_dirty_any)) && !(|wb_pend_q) &&
                   !(|(line_valid_q & ~line_pinned)) && !(|wbb_busy_q)) begin
        flush_q <= 1'b0;
      end
      ecc_flush_busy <= flush_q || (csr_ecc_flush && csr_ecc_en);
      ecc_dirty <= (|(line_valid_q & line_dirty_any)) || (|wb_pend_q) || (|wbb_busy_q);
    end
  end

endmodule
