// ECC check-byte cache

module ard_ecc_cache (
    clk,
    rst_n,
    csr_ecc_en,
    csr_bl32,
    csr_ecc_flush,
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
    ecc_flush_busy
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
  localparam GEN_LINES = ARD_ECC_LINES - ARD_ECC_RT_LINES;
  localparam CNT_W = LINE_W + 1;
  localparam BEAT_BYTES = ARD_DATA_W / 8;

  input clk;
  input rst_n;
  input csr_ecc_en;
  input csr_bl32;
  input csr_ecc_flush;

  // Lookup requests from the queues
  input txq_ecc_req_valid;
  input txq_ecc_req_wr;
  input [IDX_W-1:0] txq_ecc_req_idx;
  input [ARD_LADDR_W-1:0] txq_ecc_req_laddr;
  input txq_ecc_req_rt;
  input [ARD_PORT_W-1:0] txq_ecc_req_port;
  output reg ecc_rsp_valid;
  output reg ecc_rsp_wr;
  output reg [IDX_W-1:0] ecc_rsp_idx;
  output reg ecc_rsp_ok;
  output reg ecc_rsp_ready;
  output reg [LINE_W-1:0] ecc_rsp_line;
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

  // Line state
  reg [LINES-1:0] line_valid_q;
  reg [TAG_W-1:0] line_tag_q[0:LINES-1];
  reg [LBITS-1:0] line_chk_q[0:LINES-1];
  reg [LBYTES-1:0] line_cvalid_q[0:LINES-1];
  reg [LBYTES-1:0] line_dirty_q[0:LINES-1];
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

  // Stage one
  wire [TAG_W-1:0] req_tag;
  reg [LINES-1:0] req_hit_vec;
  reg [LINES-1:0] line_gen;
  reg [LINES-1:0] line_pinned;
  reg [LINES-1:0] line_dirty_any;
  reg [LINES-1:0] line_idle;
  reg [LINES-1:0] cand_inv;
  reg [LINES-1:0] cand_clean;
  reg [LINES-1:0] cand_dirty;
  reg [LINE_W-1:0] pick_inv;
  reg [LINE_W-1:0] pick_clean;
  reg [LINE_W-1:0] pick_dirty;
  reg pick_inv_any;
  reg pick_clean_any;
  reg pick_dirty_any;
  reg s1_valid;
  reg s1_flush;
  reg s1_wr;
  reg [IDX_W-1:0] s1_idx;
  reg [ARD_LADDR_W-1:0] s1_laddr;
  reg s1_rt;
  reg [ARD_PORT_W-1:0] s1_port;
  reg [TAG_W-1:0] s1_tag;
  reg [LINES-1:0] s1_hit_vec;
  reg s1_vic_any;
  reg [LINE_W-1:0] s1_vic;
  reg s1_fl_any;
  reg [LINE_W-1:0] s1_fl_line;

  // Stage two
  reg [LINES-1:0] touch_q;
  reg [LINES-1:0] alloc_q;
  reg [TAG_W-1:0] alloc_tag_q;
  reg [LINES-1:0] s2_hit_vec;
  reg s2_hit;
  reg [LINE_W-1:0] s2_hit_line;
  reg [CNT_W-1:0] gen_count;
  reg [OFS_W-1:0] s2_ofs;
  reg [LBYTES-1:0] s2_acc_mask;
  reg s2_group_valid;
  reg s2_hit_gen;
  reg s2_hit_fill;
  reg s2_hit_full;
  reg [LINES-1:0] line_group_valid;
  wire [LINE_W-1:0] wb_line;
  reg s2_allowed;
  reg s2_vic_ok;
  reg s2_wb_free;
  reg [WB_W-1:0] s2_wb_buf;
  reg op_pin;
  reg op_alloc;
  reg op_wb;
  reg op_inval;
  reg op_fill;
  reg [LINE_W-1:0] op_line;
  reg rsp_ok;
  reg rsp_ready;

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
  reg [LBYTES-1:0] dirty_d[0:LINES-1];
  reg [LBYTES-1:0] cvalid_d[0:LINES-1];
  reg [LBITS-1:0] chk_d[0:LINES-1];
  reg [LINES-1:0] valid_d;
  reg [LINES-1:0] wchk_line_hot;
  reg [LINES-1:0] rdi_line_hot;
  wire rdi_rt;
  reg [OFS_W-1:0] wchk_byte;
  reg [OFS_W-1:0] wchk_byte_odd;
  reg [LBYTES-1:0] wchk_mask;
  reg [OFS_W-1:0] fill_byte;

  integer i;
  integer k;

  // Place an access in its ECC line
  function automatic [TAG_W-1:0] tag_of;
    input [ARD_LADDR_W-1:3] laddr_high;
    input bl32;
    begin
      tag_of = {laddr_high[ARD_LADDR_W-1:4], laddr_high[3] & ~bl32};
    end
  endfunction

  function automatic [OFS_W-1:0] ofs_of;
    input [3:0] laddr_low;
    input bl32;
    begin
      ofs_of = bl32 ? {laddr_low[3:1], 3'b000} : {1'b0, laddr_low[2:0], 2'b00};
    end
  endfunction

  function automatic [LINE_W-1:0] encode;
    input [LINES-1:0] onehot;
    integer n;
    begin
      encode = {LINE_W{1'b0}};
      for (n = 0; n < LINES; n = n + 1) begin
        if (onehot[n]) begin
          encode = encode | n[LINE_W-1:0];
        end
      end
    end
  endfunction

  // Isolate the lowest set bit
  function automatic [LINES-1:0] lowest;
    input [LINES-1:0] cand;
    begin
      lowest = cand & (~cand + 1'b1);
    end
  endfunction

  // Find the first candidate at or after the victim pointer, wrapping around
  // The candidates above the pointer are searched beside all of them, which avoids a rotate and an add.
  function automatic [LINE_W:0] first_from;
    input [LINES-1:0] cand;
    input [LINE_W-1:0] start;
    reg [LINES-1:0] upper;
    begin
      upper = cand & ~((({{(LINES - 1) {1'b0}}, 1'b1}) << start) - 1'b1);
      first_from = {|cand, encode(lowest((|upper) ? upper : cand))};
    end
  endfunction

  assign req_tag = tag_of(txq_ecc_req_laddr[ARD_LADDR_W-1:3], csr_bl32);

  // Summarize line state
  always @(*) begin
    for (i = 0; i < LINES; i = i + 1) begin
      req_hit_vec[i] = line_valid_q[i] && line_tag_q[i] == req_tag;
      line_gen[i] = |pin_gen_q[i];
      line_pinned[i] = line_gen[i] || (|pin_rt_q[i]);
      line_dirty_any[i] = |line_dirty_q[i];
      line_idle[i] = !line_pinned[i] && !fill_pend_q[i] && !wb_pend_q[i];
      cand_inv[i] = !line_valid_q[i] && line_idle[i];
      cand_clean[i] = line_valid_q[i] && line_idle[i] && !line_dirty_any[i];
      cand_dirty[i] = line_valid_q[i] && line_idle[i] && line_dirty_any[i];
    end
    {pick_inv_any, pick_inv} = first_from(cand_inv, vptr_q);
    {pick_clean_any, pick_clean} = first_from(cand_clean, vptr_q);
    {pick_dirty_any, pick_dirty} = first_from(cand_dirty, vptr_q);
  end

  // Stage one: compare tags and choose a victim
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s1_flush <= 1'b0;
      s1_wr <= 1'b0;
      s1_idx <= {IDX_W{1'b0}};
      s1_laddr <= {ARD_LADDR_W{1'b0}};
      s1_rt <= 1'b0;
      s1_port <= {ARD_PORT_W{1'b0}};
      s1_tag <= {TAG_W{1'b0}};
      s1_hit_vec <= {LINES{1'b0}};
      s1_vic_any <= 1'b0;
      s1_vic <= {LINE_W{1'b0}};
      s1_fl_any <= 1'b0;
      s1_fl_line <= {LINE_W{1'b0}};
    end else begin
      s1_valid <= csr_ecc_en && txq_ecc_req_valid;
      s1_flush <= csr_ecc_en && flush_q && (!txq_ecc_req_valid || flush_turn_q);
      s1_wr <= txq_ecc_req_wr;
      s1_idx <= txq_ecc_req_idx;
      s1_laddr <= txq_ecc_req_laddr;
      s1_rt <= txq_ecc_req_rt && !txq_ecc_req_wr;
      s1_port <= txq_ecc_req_port;
      s1_tag <= req_tag;
      s1_hit_vec <= req_hit_vec;
      s1_vic_any <= pick_inv_any || pick_clean_any || pick_dirty_any;
      s1_vic <= pick_inv_any ? pick_inv : (pick_clean_any ? pick_clean : pick_dirty);
      s1_fl_any <= pick_dirty_any || pick_clean_any;
      s1_fl_line <= pick_dirty_any ? pick_dirty : pick_clean;
    end
  end

  // Stage two: resolve against the line touched in the previous cycle
  always @(*) begin
    for (i = 0; i < LINES; i = i + 1) begin
      if (alloc_q[i]) begin
        s2_hit_vec[i] = line_valid_q[i] && alloc_tag_q == s1_tag;
      end else begin
        s2_hit_vec[i] = s1_hit_vec[i] && line_valid_q[i];
      end
    end
    s2_hit = |s2_hit_vec;
    s2_hit_line = encode(s2_hit_vec);

    gen_count = {CNT_W{1'b0}};
    for (i = 0; i < LINES; i = i + 1) begin
      gen_count = gen_count + {{(CNT_W - 1) {1'b0}}, line_gen[i]};
    end

    s2_ofs = ofs_of(s1_laddr[3:0], csr_bl32);
    s2_acc_mask = (csr_bl32 ? {{(LBYTES - 8) {1'b0}}, 8'hFF} : {{(LBYTES - 8) {1'b0}}, 8'h0F}) << s2_ofs;

    // Select the hit line's state with the one-hot vector, which is earlier than its index
    for (i = 0; i < LINES; i = i + 1) begin
      line_group_valid[i] = &(line_cvalid_q[i] | ~s2_acc_mask);
    end
    s2_group_valid = |(s2_hit_vec & line_group_valid);
    s2_hit_gen = |(s2_hit_vec & line_gen);
    s2_hit_fill = |(s2_hit_vec & fill_pend_q);
    s2_hit_full = 1'b0;
    for (i = 0; i < LINES; i = i + 1) begin
      s2_hit_full = s2_hit_full || (s2_hit_vec[i] && (&line_cvalid_q[i]));
    end

    // A non-RT pin of a line without one needs a free general line
    s2_allowed = s1_rt || s2_hit_gen || (gen_count < GEN_LINES[CNT_W-1:0]);

    // The victim chosen in stage one must still be idle and untouched
    s2_vic_ok = s1_vic_any && !touch_q[s1_vic] && line_idle[s1_vic];
    s2_wb_free = !(&wbb_busy_q);
    s2_wb_buf = wbb_busy_q[0] ? 1'b1 : 1'b0;

    op_pin = 1'b0;
    op_alloc = 1'b0;
    op_wb = 1'b0;
    op_inval = 1'b0;
    op_fill = 1'b0;
    op_line = s2_hit_line;
    rsp_ok = 1'b0;
    rsp_ready = 1'b0;
    if (s1_valid && !s1_flush) begin
      if (s2_hit) begin
        if (s2_allowed) begin
          op_pin = 1'b1;
          rsp_ok = 1'b1;
          rsp_ready = !s1_wr && s2_group_valid;
          op_fill = !s1_wr && !s2_group_valid && !s2_hit_fill && !s2_hit_full;
        end
      end else if (s2_vic_ok && s2_allowed) begin
        op_line = s1_vic;
        if (line_valid_q[s1_vic] && line_dirty_any[s1_vic]) begin
          op_wb = s2_wb_free;
        end else begin
          op_alloc = 1'b1;
          op_pin = 1'b1;
          op_fill = !s1_wr;
          rsp_ok = 1'b1;
        end
      end
    end else if (s1_flush && s1_fl_any && !touch_q[s1_fl_line] && line_idle[s1_fl_line]) begin
      op_line = s1_fl_line;
      if (line_dirty_any[s1_fl_line]) begin
        op_wb = s2_wb_free;
      end else begin
        op_inval = 1'b1;
      end
    end
  end

  // A write-back always copies the stage-one victim or flush line, known a cycle early
  assign wb_line = (s1_valid && !s1_flush) ? s1_vic : s1_fl_line;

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
    fill_byte = {OFS_W{1'b0}};
    for (i = 0; i < LINES; i = i + 1) begin
      pin_gen_d[i] = pin_gen_q[i];
      pin_rt_d[i] = pin_rt_q[i];
      dirty_d[i] = line_dirty_q[i];
      cvalid_d[i] = line_cvalid_q[i];
      chk_d[i] = line_chk_q[i];
      valid_d[i] = line_valid_q[i];

      // Pins and unpins
      if (op_pin && op_line == i[LINE_W-1:0]) begin
        if (s1_rt) begin
          pin_rt_d[i] = pin_rt_d[i] + 1'b1;
        end else begin
          pin_gen_d[i] = pin_gen_d[i] + 1'b1;
        end
      end
      if (rdi_line_hot[i]) begin
        if (rdi_rt) begin
          pin_rt_d[i] = pin_rt_d[i] - 1'b1;
        end else begin
          pin_gen_d[i] = pin_gen_d[i] - 1'b1;
        end
      end
      if (wchk_pop && wrq_head_line == i[LINE_W-1:0]) begin
        pin_gen_d[i] = pin_gen_d[i] - 1'b1;
      end

      // Allocation, write-back copy and flush invalidation
      if (op_alloc && op_line == i[LINE_W-1:0]) begin
        valid_d[i] = 1'b1;
        dirty_d[i] = {LBYTES{1'b0}};
        cvalid_d[i] = csr_bl32 ? {LBYTES{1'b0}} : {{(LBYTES / 2) {1'b1}}, {(LBYTES / 2) {1'b0}}};
      end
      if (op_wb && op_line == i[LINE_W-1:0]) begin
        dirty_d[i] = {LBYTES{1'b0}};
      end
      if (op_inval && op_line == i[LINE_W-1:0]) begin
        valid_d[i] = 1'b0;
      end

      // Fill bytes land only where no check byte is valid yet
      if (csr_ecc_en && dp_fill_valid && dp_fill_line == i[LINE_W-1:0]) begin
        for (k = 0; k < BEAT_BYTES; k = k + 1) begin
          fill_byte = {dp_fill_beat, k[3:0]};
          if (!line_cvalid_q[i][fill_byte]) begin
            chk_d[i][fill_byte*8+:8] = dp_fill_data[k*8+:8];
          end
        end
        if (fill_last && !fill_any_err) begin
          cvalid_d[i] = {LBYTES{1'b1}};
        end
      end

      // Write check bytes are valid and dirty
      if (wchk_line_hot[i]) begin
        if (dp_wchk_en[0]) begin
          chk_d[i][wchk_byte*8+:8] = dp_wchk_data[7:0];
        end
        if (dp_wchk_en[1]) begin
          chk_d[i][wchk_byte_odd*8+:8] = dp_wchk_data[15:8];
        end
        cvalid_d[i] = cvalid_d[i] | wchk_mask;
        dirty_d[i] = dirty_d[i] | wchk_mask;
      end

      // Free a written-back line only if it is unpinned and still clean
      // The counts after this cycle are judged from the small registered values and this cycle's pins
      // and unpins, which keeps the pin arithmetic off the valid path.
      if (wri_ecc_wb && wri_wb_line == i[LINE_W-1:0] && !line_dirty_any[i] &&
          !(wchk_line_hot[i] && (|wchk_mask)) &&
          zero_after(pin_gen_q[i], op_pin && op_line == i[LINE_W-1:0] && !s1_rt,
                     rdi_line_hot[i] && !rdi_rt, wchk_pop && wrq_head_line == i[LINE_W-1:0]) &&
          zero_after(pin_rt_q[i], op_pin && op_line == i[LINE_W-1:0] && s1_rt,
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
        line_cvalid_q[n] <= {LBYTES{1'b0}};
        line_dirty_q[n] <= {LBYTES{1'b0}};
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
      alloc_tag_q <= {TAG_W{1'b0}};
      for (i = 0; i < LINES; i = i + 1) begin
        line_tag_q[i] <= {TAG_W{1'b0}};
      end
    end else if (!csr_ecc_en) begin
      clear_lines;
    end else begin
      line_valid_q <= valid_d;
      for (i = 0; i < LINES; i = i + 1) begin
        line_cvalid_q[i] <= cvalid_d[i];
        line_dirty_q[i] <= dirty_d[i];
        pin_gen_q[i] <= pin_gen_d[i];
        pin_rt_q[i] <= pin_rt_d[i];
        ecc_line_full[i] <= valid_d[i] && (&cvalid_d[i]);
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
          if (op_pin && op_line == i[LINE_W-1:0] && s1_rt && !s1_wr) begin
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
      alloc_tag_q <= s1_tag;
      if (op_alloc) begin
        alloc_q[op_line] <= 1'b1;
      end
      if (op_alloc || op_wb || op_inval) begin
        touch_q[op_line] <= 1'b1;
        vptr_q <= op_line + 1'b1;
      end
    end
  end

  // Store check bytes, which need no reset
  always @(posedge clk) begin
    for (i = 0; i < LINES; i = i + 1) begin
      line_chk_q[i] <= chk_d[i];
    end
  end

  // Answer the lookup
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_rsp_valid <= 1'b0;
      ecc_rsp_wr <= 1'b0;
      ecc_rsp_idx <= {IDX_W{1'b0}};
      ecc_rsp_ok <= 1'b0;
      ecc_rsp_ready <= 1'b0;
      ecc_rsp_line <= {LINE_W{1'b0}};
    end else begin
      ecc_rsp_valid <= s1_valid && csr_ecc_en;
      ecc_rsp_wr <= s1_wr;
      ecc_rsp_idx <= s1_idx;
      ecc_rsp_ok <= rsp_ok;
      ecc_rsp_ready <= rsp_ready;
      ecc_rsp_line <= op_line;
    end
  end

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
      .wb_copy_buf      (s2_wb_buf),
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
    end else begin
      flush_turn_q <= flush_q && !flush_turn_q;
      if (csr_ecc_flush && csr_ecc_en) begin
        flush_q <= 1'b1;
      end else if (!(|(line_valid_q & line_dirty_any)) && !(|wb_pend_q) &&
                   !(|(line_valid_q & ~line_pinned)) && !(|wbb_busy_q)) begin
        flush_q <= 1'b0;
      end
      ecc_flush_busy <= flush_q || (csr_ecc_flush && csr_ecc_en);
    end
  end

endmodule
