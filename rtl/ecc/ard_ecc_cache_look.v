// ECC cache lookup pipeline

module ard_ecc_cache_look (
    clk,
    rst_n,
    csr_ecc_en,
    csr_bl32,
    txq_ecc_req_valid,
    txq_ecc_req_wr,
    txq_ecc_req_idx,
    txq_ecc_req_laddr,
    txq_ecc_req_rt,
    txq_ecc_req_port,
    csr_ecc_drain_after,
    wb_issue,
    flush_q,
    flush_turn_q,
    line_valid_q,
    line_tag_flat,
    line_cvalid_flat,
    line_dirty_any,
    line_idle,
    line_taken,
    fill_pend_q,
    vptr_q,
    touch_q,
    alloc_q,
    wbb_busy_q,
    wb_pend_any,
    s1_wr,
    s1_idx,
    s1_laddr,
    s1_rt,
    s1_port,
    s1_tag,
    s2_ofs,
    wb_line,
    wb_buf,
    op_pin,
    op_alloc,
    op_wb,
    op_inval,
    op_fill,
    op_line,
    op_pin_line,
    rsp_ok,
    ecc_rsp_valid,
    ecc_rsp_wr,
    ecc_rsp_idx,
    ecc_rsp_ok,
    ecc_rsp_ready,
    ecc_rsp_line,
    ecc_wb_drain
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ard_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LINES = ARD_ECC_LINES;
  localparam LINE_W = ARD_ECC_LINE_W;
  localparam LBYTES = ARD_ECC_LINE_BYTES;
  localparam OFS_W = ARD_ECC_OFS_W;
  localparam TAG_W = ARD_ECC_TAG_W;
  localparam IDX_W = ARD_ECC_REQ_IDX_W;
  localparam WB_N = ARD_ECC_WB_N;
  localparam WB_W = ARD_ECC_WB_W;
  localparam TAKE_LINES = ARD_ECC_LINES - ARD_ECC_RT_LINES;
  localparam CNT_W = LINE_W + 1;
  localparam REFUSE_W = 4;

  input clk;
  input rst_n;
  input csr_ecc_en;
  input csr_bl32;

  // Lookup requests from the queues
  input txq_ecc_req_valid;
  input txq_ecc_req_wr;
  input [IDX_W-1:0] txq_ecc_req_idx;
  input [ARD_LADDR_W-1:0] txq_ecc_req_laddr;
  input txq_ecc_req_rt;
  input [ARD_PORT_W-1:0] txq_ecc_req_port;
  input [REFUSE_W-1:0] csr_ecc_drain_after;
  input wb_issue;
  input flush_q;
  input flush_turn_q;

  // Line state
  input [LINES-1:0] line_valid_q;
  input [LINES*TAG_W-1:0] line_tag_flat;
  input [LINES*LBYTES-1:0] line_cvalid_flat;
  input [LINES-1:0] line_dirty_any;
  input [LINES-1:0] line_idle;
  input [LINES-1:0] line_taken;
  input [LINES-1:0] fill_pend_q;
  input [LINE_W-1:0] vptr_q;
  input [LINES-1:0] touch_q;
  input [LINES-1:0] alloc_q;
  input [WB_N-1:0] wbb_busy_q;
  input wb_pend_any;

  // Stage-two operation
  output reg s1_wr;
  output reg [IDX_W-1:0] s1_idx;
  output reg [ARD_LADDR_W-1:0] s1_laddr;
  output reg s1_rt;
  output reg [ARD_PORT_W-1:0] s1_port;
  output reg [TAG_W-1:0] s1_tag;
  output reg [OFS_W-1:0] s2_ofs;
  output [LINE_W-1:0] wb_line;
  output [WB_W-1:0] wb_buf;
  output reg op_pin;
  output reg op_alloc;
  output reg op_wb;
  output reg op_inval;
  output reg op_fill;
  output reg [LINE_W-1:0] op_line;
  output [LINE_W-1:0] op_pin_line;
  output reg rsp_ok;

  // Answer
  output reg ecc_rsp_valid;
  output reg ecc_rsp_wr;
  output reg [IDX_W-1:0] ecc_rsp_idx;
  output reg ecc_rsp_ok;
  output reg ecc_rsp_ready;
  output reg [LINE_W-1:0] ecc_rsp_line;
  output reg ecc_wb_drain;

  // Stage one
  wire [TAG_W-1:0] req_tag;
  reg [LINES-1:0] req_hit_vec;
  reg [LINES-1:0] cand_inv;
  reg [LINES-1:0] cand_clean;
  reg [LINES-1:0] cand_dirty;
  reg [LINE_W-1:0] pick_inv;
  reg [LINE_W-1:0] pick_clean;
  reg [LINE_W-1:0] pick_dirty;
  reg pick_inv_any;
  reg pick_clean_any;
  reg pick_dirty_any;
  reg [CNT_W-1:0] taken_count;
  reg s1_valid;
  reg s1_flush;
  reg s1_inherit;
  reg [LINES-1:0] s1_hit_vec;
  reg s1_same_tag;
  reg s1_vic_any;
  reg [LINE_W-1:0] s1_vic;
  reg s1_fl_any;
  reg [LINE_W-1:0] s1_fl_line;
  reg [CNT_W-1:0] taken_count_q;
  reg took_q;
  reg wb_out_q;
  reg over_q;

  // Refusals since the last write-back WR
  reg rsp_rt_q;
  reg rsp_flush_q;
  reg [REFUSE_W-1:0] refuse_count_q;
  wire [REFUSE_W-1:0] drain_limit;

  // Stage two
  reg [LINES-1:0] s2_hit_vec;
  reg s2_hit;
  reg [LINE_W-1:0] s2_hit_line;
  reg [LBYTES-1:0] s2_acc_mask;
  reg [LINES-1:0] line_group_valid;
  reg [LINES-1:0] line_full;
  reg s2_group_valid;
  reg s2_hit_taken;
  reg s2_hit_fill;
  reg s2_hit_full;
  reg s2_room;
  reg s2_allowed;
  reg s2_vic_ok;
  reg s2_vic_clean;
  reg s2_fl_ok;
  reg s2_fl_dirty;
  reg s2_wb_free;
  reg op_take;
  reg rsp_ready;

  integer i;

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

  `include "ard_line_fn.vh"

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

  // Compare tags, sort idle lines and count taken lines
  always @(*) begin
    taken_count = {CNT_W{1'b0}};
    for (i = 0; i < LINES; i = i + 1) begin
      req_hit_vec[i] = line_valid_q[i] && line_tag_flat[i*TAG_W+:TAG_W] == req_tag;
      cand_inv[i] = !line_valid_q[i] && line_idle[i];
      cand_clean[i] = line_valid_q[i] && line_idle[i] && !line_dirty_any[i];
      cand_dirty[i] = line_valid_q[i] && line_idle[i] && line_dirty_any[i];
      taken_count = taken_count + {{(CNT_W - 1) {1'b0}}, line_taken[i]};
    end
    {pick_inv_any, pick_inv} = first_from(cand_inv, vptr_q);
    {pick_clean_any, pick_clean} = first_from(cand_clean, vptr_q);
    {pick_dirty_any, pick_dirty} = first_from(cand_dirty, vptr_q);
  end

  // Stage one: register the tag compare and the victims
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s1_flush <= 1'b0;
      s1_wr <= 1'b0;
      s1_idx <= {IDX_W{1'b0}};
      s1_laddr <= {ARD_LADDR_W{1'b0}};
      s1_rt <= 1'b0;
      s1_inherit <= 1'b0;
      s1_port <= {ARD_PORT_W{1'b0}};
      s1_tag <= {TAG_W{1'b0}};
      s1_hit_vec <= {LINES{1'b0}};
      s1_same_tag <= 1'b0;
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
      s1_inherit <= txq_ecc_req_rt && txq_ecc_req_wr;
      s1_port <= txq_ecc_req_port;
      s1_tag <= req_tag;
      s1_hit_vec <= req_hit_vec;
      s1_same_tag <= req_tag == s1_tag;
      s1_vic_any <= pick_inv_any || pick_clean_any || pick_dirty_any;
      s1_vic <= pick_inv_any ? pick_inv : (pick_clean_any ? pick_clean : pick_dirty);
      s1_fl_any <= pick_dirty_any || pick_clean_any;
      s1_fl_line <= pick_dirty_any ? pick_dirty : pick_clean;
    end
  end

  // Register the count of taken lines
  // The line past the limit is written back only from every other slot and while no write-back is
  // outstanding, also a cycle ago. The count and the pending flags lag the copy by a cycle, and this
  // keeps a second write-back from starting before they see the first.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_count_q <= {CNT_W{1'b0}};
      took_q <= 1'b0;
      wb_out_q <= 1'b0;
      over_q <= 1'b0;
    end else begin
      taken_count_q <= taken_count;
      took_q <= csr_ecc_en && op_take;
      wb_out_q <= wb_pend_any;
      over_q <= csr_ecc_en && (taken_count > TAKE_LINES[CNT_W-1:0]) && !wb_pend_any && !wb_out_q && !over_q;
    end
  end

  // Count refusals and ask for a write drain
  // A refused real-time lookup asks at once, because the bound allows it only one write-back.
  assign drain_limit = (csr_ecc_drain_after == {REFUSE_W{1'b0}}) ? {{(REFUSE_W - 1) {1'b0}}, 1'b1} :
      csr_ecc_drain_after;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_rt_q <= 1'b0;
      rsp_flush_q <= 1'b0;
      refuse_count_q <= {REFUSE_W{1'b0}};
      ecc_wb_drain <= 1'b0;
    end else begin
      rsp_rt_q <= s1_rt || s1_inherit;
      rsp_flush_q <= s1_flush;
      if (!csr_ecc_en || wb_issue) begin
        refuse_count_q <= {REFUSE_W{1'b0}};
      end else if (ecc_rsp_valid && !ecc_rsp_ok && !rsp_flush_q) begin
        if (rsp_rt_q) begin
          refuse_count_q <= {REFUSE_W{1'b1}};
        end else if (refuse_count_q != {REFUSE_W{1'b1}}) begin
          refuse_count_q <= refuse_count_q + 1'b1;
        end
      end
      ecc_wb_drain <= csr_ecc_en && wb_out_q && (refuse_count_q >= drain_limit);
    end
  end

  // Stage two: resolve against the line touched in the previous cycle
  // A line allocated a cycle ago hits when its tag matched this request's in stage one.
  always @(*) begin
    for (i = 0; i < LINES; i = i + 1) begin
      s2_hit_vec[i] = line_valid_q[i] && (alloc_q[i] ? s1_same_tag : s1_hit_vec[i]);
    end
    s2_hit = |s2_hit_vec;
    s2_hit_line = encode(s2_hit_vec);

    s2_ofs = ofs_of(s1_laddr[3:0], csr_bl32);
    s2_acc_mask = (csr_bl32 ? {{(LBYTES - 8) {1'b0}}, 8'hFF} : {{(LBYTES - 8) {1'b0}}, 8'h0F}) << s2_ofs;

    // Select the hit line's state with the one-hot vector, which is earlier than its index
    for (i = 0; i < LINES; i = i + 1) begin
      line_group_valid[i] = &(line_cvalid_flat[i*LBYTES+:LBYTES] | ~s2_acc_mask);
      line_full[i] = &line_cvalid_flat[i*LBYTES+:LBYTES];
    end
    s2_group_valid = |(s2_hit_vec & line_group_valid);
    s2_hit_taken = |(s2_hit_vec & line_taken);
    s2_hit_fill = |(s2_hit_vec & fill_pend_q);
    s2_hit_full = |(s2_hit_vec & line_full);

    // Let a general request take one more line only below the limit
    // The count is a cycle old, so a line taken by the previous operation is added here. A write that
    // holds a late real-time read's priority passes the limit and takes the line for that read, which
    // then hits it instead of needing one of the real-time lines.
    s2_room = took_q ? (taken_count_q < TAKE_LINES[CNT_W-1:0] - 1'b1) : (taken_count_q < TAKE_LINES[CNT_W-1:0]);
    s2_allowed = s1_rt || s1_inherit || s2_hit_taken || s2_room;

    // The victim and write-back line chosen in stage one must still be idle and untouched
    s2_vic_ok = s1_vic_any && !touch_q[s1_vic] && line_idle[s1_vic];
    s2_vic_clean = !(line_valid_q[s1_vic] && line_dirty_any[s1_vic]);
    s2_fl_ok = s1_fl_any && !touch_q[s1_fl_line] && line_idle[s1_fl_line];
    s2_fl_dirty = line_valid_q[s1_fl_line] && line_dirty_any[s1_fl_line];
    s2_wb_free = !(&wbb_busy_q);

    op_pin = 1'b0;
    op_alloc = 1'b0;
    op_wb = 1'b0;
    op_inval = 1'b0;
    op_fill = 1'b0;
    op_line = s2_hit_line;
    rsp_ok = 1'b0;
    rsp_ready = 1'b0;
    if (s1_valid && !s1_flush) begin
      if (s2_hit && s2_allowed) begin
        op_pin = 1'b1;
        rsp_ok = 1'b1;
        rsp_ready = !s1_wr && s2_group_valid;
        op_fill = !s1_wr && !s2_group_valid && !s2_hit_fill && !s2_hit_full;
      end else if (!s2_hit && s2_allowed && s2_vic_ok && s2_vic_clean) begin
        op_line  = s1_vic;
        op_alloc = 1'b1;
        op_pin   = 1'b1;
        op_fill  = !s1_wr;
        rsp_ok   = 1'b1;
      end else if (!s2_allowed || s2_vic_ok) begin
        // Write back an idle dirty line, so a line is freed at its WR
        // A dirty victim is the dirty line of stage one, because a dirty line is chosen only when no
        // invalid or clean line is idle.
        op_line = s1_fl_line;
        op_wb   = s2_fl_ok && s2_fl_dirty && s2_wb_free;
      end
    end else if (s1_flush && s2_fl_ok) begin
      op_line = s1_fl_line;
      op_wb = s2_fl_dirty && s2_wb_free;
      op_inval = !s2_fl_dirty;
    end else if (!s1_valid && over_q) begin
      // Write a line back from an empty slot while writes of late reads hold lines past the limit
      op_line = s1_fl_line;
      op_wb   = s2_fl_ok && s2_fl_dirty && s2_wb_free;
    end

    op_take = op_pin && !s1_rt && !s2_hit_taken;
  end

  // Copy the stage-one dirty line, known a cycle early, into the lower free buffer
  assign wb_line = s1_fl_line;
  assign wb_buf  = wbb_busy_q[0] ? 1'b1 : 1'b0;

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

  // Name the pinned line apart from the write-back line, which keeps the victim checks off the pin counts
  assign op_pin_line = s2_hit ? s2_hit_line : s1_vic;

endmodule
