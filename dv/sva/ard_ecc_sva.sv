// ECC cache and unit checkers

module ard_ecc_cache_sva (
    input         clk,
    input         rst_n,
    input         csr_ecc_en,
    input         csr_bl32,
    input         txq_ecc_req_valid,
    input         ecc_rsp_valid,
    input  [15:0] line_valid_q,
    input  [399:0] line_tag_flat,
    input  [1023:0] line_cvalid_flat,
    input  [1023:0] line_dirty_flat,
    input  [111:0] pin_gen_flat,
    input  [111:0] pin_rt_flat,
    input  [15:0] fill_pend_q,
    input  [15:0] fill_sent_q,
    input  [15:0] wb_pend_q,
    input  [ 1:0] wbb_busy_q,
    input  [15:0] line_taken,
    input  [ 4:0] taken_count_q,
    input  [ 7:0] wbb_line_flat,
    input         op_pin,
    input         op_rt,
    input         op_inherit,
    input         op_alloc,
    input         op_wb,
    input         op_inval,
    input  [ 3:0] op_line,
    input         rdi_valid,
    input         rdi_pinned,
    input  [ 3:0] rdi_line,
    input  [ 5:0] rdi_ofs,
    input         wri_valid,
    input         wri_ecc_wb,
    input         wri_granted,
    input         wri_buf,
    input  [ 3:0] wrq_wr_ptr_q,
    input  [ 3:0] wrq_rd_ptr_q,
    input  [31:0] wrq_line_flat,
    input  [47:0] wrq_ofs_flat,
    input         dp_wchk_valid,
    input         dp_fill_valid,
    input  [ 3:0] dp_fill_line,
    input         dp_ecc_wb_rd_en,
    input         dp_ecc_wb_rd_buf
);

  localparam LINES = 16;
  localparam TAKE_LINES = 12;
  localparam PIN_MAX = 7'd96;

  wire [3:0] wrq_count = wrq_wr_ptr_q - wrq_rd_ptr_q;
  wire [63:0] rdi_cvalid = line_cvalid_flat[rdi_line*64+:64];
  wire [63:0] rdi_acc = (csr_bl32 ? 64'hFF : 64'h0F) << rdi_ofs;
  wire [6:0] op_pin_gen = pin_gen_flat[op_line*7+:7];
  wire [6:0] op_pin_rt = pin_rt_flat[op_line*7+:7];
  wire op_take_new = op_pin && !op_rt && !line_taken[op_line];

  logic [4:0] taken_lines;
  logic tags_unique;
  logic pins_bounded;
  logic wrq_clash;
  integer i;
  integer j;

  // Summarize the lines
  always_comb begin
    taken_lines = 5'd0;
    tags_unique = 1'b1;
    pins_bounded = 1'b1;
    for (i = 0; i < LINES; i++) begin
      if (pin_gen_flat[i*7+:7] != 7'd0 || line_dirty_flat[i*64+:64] != 64'd0 || wb_pend_q[i]) taken_lines++;
      if (pin_gen_flat[i*7+:7] > PIN_MAX || pin_rt_flat[i*7+:7] > PIN_MAX) pins_bounded = 1'b0;
      for (j = i + 1; j < LINES; j++) begin
        if (line_valid_q[i] && line_valid_q[j] && line_tag_flat[i*25+:25] == line_tag_flat[j*25+:25]) begin
          tags_unique = 1'b0;
        end
      end
    end
    wrq_clash = 1'b0;
    for (i = 0; i < 8; i++) begin
      if (i[3:0] < wrq_count) begin
        if (wrq_line_flat[((wrq_rd_ptr_q[2:0] + i[2:0]) & 3'h7)*4+:4] == rdi_line &&
            wrq_ofs_flat[((wrq_rd_ptr_q[2:0] + i[2:0]) & 3'h7)*6+:6] == rdi_ofs) begin
          wrq_clash = 1'b1;
        end
      end
    end
  end

  // Lookups only with ECC on, answered two cycles later
  a_req_ecc_on :
  assert property (@(posedge clk) disable iff (!rst_n) txq_ecc_req_valid |-> csr_ecc_en);

  a_rsp_timing :
  assert property (@(posedge clk) disable iff (!rst_n)
    txq_ecc_req_valid && csr_ecc_en ##1 csr_ecc_en |-> ##1 ecc_rsp_valid);

  // At most one valid line per tag
  a_tags_unique :
  assert property (@(posedge clk) disable iff (!rst_n) tags_unique);

  // Pin counts stay within the number of queue entries
  a_pins_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) pins_bounded);

  // Lines are taken one at a time, by a grant
  a_taken_rise :
  assert property (@(posedge clk) disable iff (!rst_n)
    taken_lines > $past(taken_lines) |-> taken_lines == $past(taken_lines) + 5'd1 && $past(op_take_new));

  // Only a write with a late real-time read's priority takes a line past the 12th
  a_taken_past_limit :
  assert property (@(posedge clk) disable iff (!rst_n) op_take_new && taken_lines >= TAKE_LINES |-> op_inherit);

  a_taken_count :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> taken_count_q == $past(taken_lines));

  // A victim or flushed line is idle
  a_victim_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    op_alloc || op_wb || op_inval |->
      op_pin_gen == 7'd0 && op_pin_rt == 7'd0 && !fill_pend_q[op_line] && !wb_pend_q[op_line]);

  // A write-back starts only with a free buffer and on a dirty line
  a_wb_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) op_wb |-> !(&wbb_busy_q));

  a_wb_dirty :
  assert property (@(posedge clk) disable iff (!rst_n)
    op_wb |-> line_valid_q[op_line] && (line_dirty_flat[op_line*64+:64] != 64'd0));

  // A line is freed only when unpinned, clean and without a fill
  for (genvar line = 0; line < LINES; line++) begin : g_line
    a_free_clean :
    assert property (@(posedge clk) disable iff (!rst_n || !csr_ecc_en)
      line_valid_q[line] ##1 (!line_valid_q[line] && csr_ecc_en) |->
        pin_gen_flat[line*7+:7] == 7'd0 && pin_rt_flat[line*7+:7] == 7'd0 &&
        line_dirty_flat[line*64+:64] == 64'd0 && !fill_pend_q[line]);

    a_untaken_clean :
    assert property (@(posedge clk) disable iff (!rst_n)
      !line_taken[line] |->
        line_dirty_flat[line*64+:64] == 64'd0 && pin_gen_flat[line*7+:7] == 7'd0 && !wb_pend_q[line]);

    // Check bytes turn dirty only under a general pin
    a_dirty_needs_pin :
    assert property (@(posedge clk) disable iff (!rst_n || !csr_ecc_en)
      line_dirty_flat[line*64+:64] == 64'd0 && pin_gen_flat[line*7+:7] == 7'd0 |=>
        line_dirty_flat[line*64+:64] == 64'd0);

    a_fill_implies_valid :
    assert property (@(posedge clk) disable iff (!rst_n) fill_pend_q[line] |-> line_valid_q[line]);

    a_wb_pend_valid :
    assert property (@(posedge clk) disable iff (!rst_n) wb_pend_q[line] |-> line_valid_q[line]);
  end

  // A read's check bytes are valid and settled when its RD issues
  a_rd_bytes_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    rdi_valid && rdi_pinned |-> (rdi_cvalid & rdi_acc) == rdi_acc);

  a_rd_no_pending_write :
  assert property (@(posedge clk) disable iff (!rst_n) rdi_valid && rdi_pinned |-> !wrq_clash);

  // Data writes issue only once granted
  a_wr_granted :
  assert property (@(posedge clk) disable iff (!rst_n) wri_valid && !wri_ecc_wb |-> wri_granted);

  a_wb_issue_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
    wri_ecc_wb |-> wbb_busy_q[wri_buf] && wb_pend_q[wbb_line_flat[wri_buf*4+:4]]);

  // The write queue of check bytes neither overflows nor runs dry
  a_wrq_bound :
  assert property (@(posedge clk) disable iff (!rst_n) wrq_count <= 4'd8);

  a_wchk_expected :
  assert property (@(posedge clk) disable iff (!rst_n) csr_ecc_en && dp_wchk_valid |-> wrq_count != 4'd0);

  // Fill data and buffer reads match outstanding work
  a_fill_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
    csr_ecc_en && dp_fill_valid |-> fill_pend_q[dp_fill_line] && fill_sent_q[dp_fill_line]);

  a_wb_read_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
    csr_ecc_en && dp_ecc_wb_rd_en |-> wbb_busy_q[dp_ecc_wb_rd_buf]);

endmodule

module ard_ecc_sva (
    input        clk,
    input        rst_n,
    input        csr_ecc_en,
    input        ecc_ird_valid,
    input        ecc_ird_rsv,
    input [ 8:0] ecc_ird_tag,
    input [27:0] ecc_ird_laddr,
    input        qos_ird_ready,
    input        ecc_iwr_valid,
    input        ecc_iwr_rsv,
    input [ 1:0] ecc_iwr_src,
    input [27:0] ecc_iwr_laddr,
    input [63:0] ecc_iwr_mask,
    input        qos_iwr_ready,
    input        chk_push,
    input        chk_full,
    input        ecc_chk_valid,
    input        dp_chk_pop
);

  // Fills and write-backs hold until taken, and only they may pass a waiting scrub access
  a_ird_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !csr_ecc_en)
    ecc_ird_valid && !qos_ird_ready ##1 csr_ecc_en |->
      ecc_ird_valid && ($past(ecc_ird_rsv) ? (ecc_ird_rsv && $stable(ecc_ird_tag) && $stable(ecc_ird_laddr)) :
      (ecc_ird_rsv || $stable(ecc_ird_laddr))));

  a_iwr_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !csr_ecc_en)
    ecc_iwr_valid && !qos_iwr_ready ##1 csr_ecc_en |->
      ecc_iwr_valid && ($past(ecc_iwr_rsv) ?
      (ecc_iwr_rsv && $stable(ecc_iwr_src) && $stable(ecc_iwr_laddr) && $stable(ecc_iwr_mask)) :
      (ecc_iwr_rsv || ($stable(ecc_iwr_src) && $stable(ecc_iwr_laddr)))));

  // Fills and write-backs are the reserved internal requests
  a_ird_rsv :
  assert property (@(posedge clk) disable iff (!rst_n) ecc_ird_valid |-> ecc_ird_rsv == (ecc_ird_tag[8:7] == 2'd2));

  // No internal traffic with ECC off
  a_idle_off :
  assert property (@(posedge clk) disable iff (!rst_n) !csr_ecc_en |=> !ecc_ird_valid && !ecc_iwr_valid);

  // The check-byte FIFO neither overflows nor underflows
  a_chk_push :
  assert property (@(posedge clk) disable iff (!rst_n) chk_push |-> !chk_full);

  a_chk_pop :
  assert property (@(posedge clk) disable iff (!rst_n) dp_chk_pop |-> ecc_chk_valid);

endmodule

bind ard_ecc_cache ard_ecc_cache_sva u_sva (
    .clk(clk),
    .rst_n(rst_n),
    .csr_ecc_en(csr_ecc_en),
    .csr_bl32(csr_bl32),
    .txq_ecc_req_valid(txq_ecc_req_valid),
    .ecc_rsp_valid(ecc_rsp_valid),
    .line_valid_q(line_valid_q),
    .line_tag_flat({line_tag_q[15], line_tag_q[14], line_tag_q[13], line_tag_q[12], line_tag_q[11], line_tag_q[10], line_tag_q[9], line_tag_q[8], line_tag_q[7], line_tag_q[6], line_tag_q[5], line_tag_q[4], line_tag_q[3], line_tag_q[2], line_tag_q[1], line_tag_q[0]}),
    .line_cvalid_flat({line_cvalid_q[15], line_cvalid_q[14], line_cvalid_q[13], line_cvalid_q[12], line_cvalid_q[11], line_cvalid_q[10], line_cvalid_q[9], line_cvalid_q[8], line_cvalid_q[7], line_cvalid_q[6], line_cvalid_q[5], line_cvalid_q[4], line_cvalid_q[3], line_cvalid_q[2], line_cvalid_q[1], line_cvalid_q[0]}),
    .line_dirty_flat({line_dirty_q[15], line_dirty_q[14], line_dirty_q[13], line_dirty_q[12], line_dirty_q[11], line_dirty_q[10], line_dirty_q[9], line_dirty_q[8], line_dirty_q[7], line_dirty_q[6], line_dirty_q[5], line_dirty_q[4], line_dirty_q[3], line_dirty_q[2], line_dirty_q[1], line_dirty_q[0]}),
    .pin_gen_flat({pin_gen_q[15], pin_gen_q[14], pin_gen_q[13], pin_gen_q[12], pin_gen_q[11], pin_gen_q[10], pin_gen_q[9], pin_gen_q[8], pin_gen_q[7], pin_gen_q[6], pin_gen_q[5], pin_gen_q[4], pin_gen_q[3], pin_gen_q[2], pin_gen_q[1], pin_gen_q[0]}),
    .pin_rt_flat({pin_rt_q[15], pin_rt_q[14], pin_rt_q[13], pin_rt_q[12], pin_rt_q[11], pin_rt_q[10], pin_rt_q[9], pin_rt_q[8], pin_rt_q[7], pin_rt_q[6], pin_rt_q[5], pin_rt_q[4], pin_rt_q[3], pin_rt_q[2], pin_rt_q[1], pin_rt_q[0]}),
    .fill_pend_q(fill_pend_q),
    .fill_sent_q(fill_sent_q),
    .wb_pend_q(wb_pend_q),
    .wbb_busy_q(wbb_busy_q),
    .line_taken(line_taken),
    .taken_count_q(u_look.taken_count_q),
    .wbb_line_flat({u_wbb.wbb_line_q[1], u_wbb.wbb_line_q[0]}),
    .op_pin(op_pin),
    .op_rt(s1_rt),
    .op_inherit(u_look.s1_inherit),
    .op_alloc(op_alloc),
    .op_wb(op_wb),
    .op_inval(op_inval),
    .op_line(op_line),
    .rdi_valid(rdi_valid),
    .rdi_pinned(rdi_pinned),
    .rdi_line(rdi_line),
    .rdi_ofs(rdi_ofs),
    .wri_valid(u_ent.wri_valid),
    .wri_ecc_wb(wri_ecc_wb),
    .wri_granted(u_ent.wq_gnt_q[bnk_col_issue_idx[4:0]]),
    .wri_buf(wri_buf),
    .wrq_wr_ptr_q(u_ent.wrq_wr_ptr_q),
    .wrq_rd_ptr_q(u_ent.wrq_rd_ptr_q),
    .wrq_line_flat({u_ent.wrq_line_q[7], u_ent.wrq_line_q[6], u_ent.wrq_line_q[5], u_ent.wrq_line_q[4], u_ent.wrq_line_q[3], u_ent.wrq_line_q[2], u_ent.wrq_line_q[1], u_ent.wrq_line_q[0]}),
    .wrq_ofs_flat({u_ent.wrq_ofs_q[7], u_ent.wrq_ofs_q[6], u_ent.wrq_ofs_q[5], u_ent.wrq_ofs_q[4], u_ent.wrq_ofs_q[3], u_ent.wrq_ofs_q[2], u_ent.wrq_ofs_q[1], u_ent.wrq_ofs_q[0]}),
    .dp_wchk_valid(dp_wchk_valid),
    .dp_fill_valid(dp_fill_valid),
    .dp_fill_line(dp_fill_line),
    .dp_ecc_wb_rd_en(dp_ecc_wb_rd_en),
    .dp_ecc_wb_rd_buf(dp_ecc_wb_rd_buf)
);

bind ard_ecc ard_ecc_sva u_sva (
    .clk(clk),
    .rst_n(rst_n),
    .csr_ecc_en(csr_ecc_en),
    .ecc_ird_valid(ecc_ird_valid),
    .ecc_ird_rsv(ecc_ird_rsv),
    .ecc_ird_tag(ecc_ird_tag),
    .ecc_ird_laddr(ecc_ird_laddr),
    .qos_ird_ready(qos_ird_ready),
    .ecc_iwr_valid(ecc_iwr_valid),
    .ecc_iwr_rsv(ecc_iwr_rsv),
    .ecc_iwr_src(ecc_iwr_src),
    .ecc_iwr_laddr(ecc_iwr_laddr),
    .ecc_iwr_mask(ecc_iwr_mask),
    .qos_iwr_ready(qos_iwr_ready),
    .chk_push(chk_push),
    .chk_full(chk_full),
    .ecc_chk_valid(ecc_chk_valid),
    .dp_chk_pop(dp_chk_pop)
);
