// Data path unit test

module tb_dp;

  `include "ard_ecc_defs.vh"

  localparam [1:0] SRC_PORT = 2'd0;
  localparam [1:0] SRC_ECCWB = 2'd1;
  localparam [1:0] SRC_SCRUB = 2'd2;
  localparam [1:0] SRC_ZERO = 2'd3;
  localparam [1:0] KIND_PORT = 2'd0;
  localparam [1:0] KIND_MRR = 2'd1;
  localparam [1:0] KIND_FILL = 2'd2;
  localparam [1:0] KIND_INT = 2'd3;

  // Poison pattern of the interface specification
  localparam [7:0] POISON_SPEC = 8'h7F;

  reg clk;
  reg rst_n;
  reg bnk_wr_issue_valid;
  reg [6:0] bnk_wr_issue_wbl;
  reg [63:0] bnk_wr_issue_mask;
  reg [1:0] col_wsrc;
  reg [7:0] col_poison;
  reg [511:0] csr_tim_act;
  reg csr_bl32;
  reg csr_ecc_en;
  wire dp_wb_rd_en;
  wire [6:0] dp_wb_rd_line;
  wire [1:0] dp_wb_rd_beat;
  reg [127:0] axi_wb_rd_data;
  wire dp_wbl_free_valid;
  wire [6:0] dp_wbl_free_line;
  wire dp_ecc_wb_rd_en;
  wire dp_ecc_wb_rd_buf;
  wire [1:0] dp_ecc_wb_rd_beat;
  reg [127:0] ecc_wb_rd_data;
  wire dp_wchk_valid;
  wire [1:0] dp_wchk_beat;
  wire dp_wchk_last;
  wire [1:0] dp_wchk_en;
  wire [15:0] dp_wchk_data;
  wire dp_wr_valid;
  wire [127:0] dp_wr_data;
  wire [15:0] dp_wr_mask;
  reg phy_rd_beat_valid;
  reg [127:0] phy_rd_beat_data;
  reg [8:0] phy_rd_beat_tag;
  reg [1:0] phy_rd_beat_idx;
  reg phy_rd_beat_err;
  reg ecc_chk_valid;
  reg [63:0] ecc_chk_data;
  reg [27:0] ecc_chk_laddr;
  reg [2:0] ecc_chk_port;
  wire dp_chk_pop;
  wire dp_rb_wr_valid;
  wire [6:0] dp_rb_wr_line;
  wire [1:0] dp_rb_wr_beat;
  wire [127:0] dp_rb_wr_data;
  wire dp_rb_wr_err;
  wire dp_rd_cycle;
  wire dp_fill_valid;
  wire [3:0] dp_fill_line;
  wire [1:0] dp_fill_beat;
  wire [127:0] dp_fill_data;
  wire dp_fill_err;
  reg scrub_wb_stale;
  wire dp_scrub_rd_done;
  wire [7:0] dp_scrub_rd_ce;
  wire [7:0] dp_scrub_rd_ue;
  wire dp_scrub_wb_done;
  wire [4:0] dp_rmw_idx;
  reg [6:0] txq_rmw_wbl;
  reg [63:0] txq_rmw_mask;
  wire dp_wb_wr_valid;
  wire [6:0] dp_wb_wr_line;
  wire [1:0] dp_wb_wr_beat;
  wire [127:0] dp_wb_wr_data;
  wire [15:0] dp_wb_wr_strb;
  reg axi_wb_wr_ready;
  wire dp_rmw_done_valid;
  wire [4:0] dp_rmw_done_idx;
  wire [7:0] dp_rmw_done_poison;
  wire [1:0] dp_err_valid;
  wire [1:0] dp_err_ue;
  wire [15:0] dp_err_syndrome;
  wire [28:0] dp_err_beat_addr;
  wire [2:0] dp_err_port;
  wire [1:0] dp_err_src;

  ard_dp u_dut (.*);

  initial begin
    clk = 0;
    forever #5 clk = ~clk;
  end

  integer cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  integer pass_count = 0;
  integer fail_count = 0;
  task automatic check(input cond, input [8*60-1:0] what);
    if (cond) pass_count++;
    else begin
      fail_count++;
      if (fail_count < 20) $display("FAIL @%0d: %0s", cycle, what);
    end
  endtask

  // Reference check byte: XOR of the check-matrix columns of the set data bits
  function automatic [7:0] model_check(input [63:0] data);
    reg [7:0] acc;
    acc = 8'd0;
    for (int pos = 0; pos < 64; pos++) if (data[pos]) acc ^= ARD_ECC_HCOL[pos*8+:8];
    return acc;
  endfunction

  function automatic [7:0] code_column(input int pos);
    return (pos < 64) ? ARD_ECC_HCOL[pos*8+:8] : (8'd1 << (pos - 64));
  endfunction

  // Write source models
  reg [127:0] wb_mem[0:127][0:3];
  reg [127:0] eccwb_mem[0:1][0:3];
  reg [127:0] scrub_model[0:3];
  always @(posedge clk) if (dp_wb_rd_en) axi_wb_rd_data <= wb_mem[dp_wb_rd_line][dp_wb_rd_beat];
  always @(posedge clk) if (dp_ecc_wb_rd_en) ecc_wb_rd_data <= eccwb_mem[dp_ecc_wb_rd_buf][dp_ecc_wb_rd_beat];

  // Expected write beats by cycle
  reg exp_valid[int];
  reg [127:0] exp_data[int];
  reg [15:0] exp_mask[int];
  reg exp_chk[int];
  reg [1:0] exp_chk_en[int];
  reg [15:0] exp_chk_data[int];
  reg [1:0] exp_chk_beat[int];
  reg exp_chk_last[int];
  int free_queue[$];
  int scrub_wb_expected = 0;
  int scrub_wb_seen = 0;

  always @(negedge clk) begin
    if (rst_n) begin
      if (exp_valid.exists(cycle)) begin
        check(dp_wr_valid && dp_wr_data == exp_data[cycle] && dp_wr_mask == exp_mask[cycle], "write beat");
        check(dp_wchk_valid == exp_chk[cycle], "check-byte beat valid");
        if (exp_chk[cycle]) begin
          check(dp_wchk_en == exp_chk_en[cycle] && dp_wchk_beat == exp_chk_beat[cycle] &&
                dp_wchk_last == exp_chk_last[cycle], "check-byte beat fields");
          check((dp_wchk_data[7:0] == exp_chk_data[cycle][7:0] || !exp_chk_en[cycle][0]) &&
                (dp_wchk_data[15:8] == exp_chk_data[cycle][15:8] || !exp_chk_en[cycle][1]),
                "check bytes");
        end
        exp_valid.delete(cycle);
      end else begin
        check(!dp_wr_valid && !dp_wchk_valid, "no stray write beat");
      end
      if (dp_wbl_free_valid) begin
        check(free_queue.size() > 0 && free_queue[0] == dp_wbl_free_line, "free order");
        if (free_queue.size() > 0) void'(free_queue.pop_front());
      end
      if (dp_scrub_wb_done) scrub_wb_seen++;
    end
  end

  // Issue one write and record its beats
  task automatic issue_write(input int wdlat, input int burst, input bit ecc, input [1:0] src);
    int line;
    reg [63:0] mask;
    reg [7:0] poison;
    reg [127:0] data;
    reg [15:0] strb;
    reg [15:0] wstrb;
    reg [1:0] en;
    reg [1:0] bad;
    reg [15:0] chk;
    int at;
    do line = $urandom % 128; while (line inside {free_queue});
    for (int beat = 0; beat < 4; beat++) wb_mem[line][beat] = {$urandom, $urandom, $urandom, $urandom};
    mask = {$urandom, $urandom};
    case ($urandom % 4)
      0: mask = '1;
      1: for (int word = 0; word < 8; word++) if ($urandom % 2) mask[word*8+:8] = 8'h00; else mask[word*8+:8] = 8'hFF;
      default: ;
    endcase
    poison = ecc && ($urandom % 4 == 0) ? $urandom : 8'd0;
    if (src == SRC_ECCWB) begin
      line = $urandom % 2;
      poison = 8'd0;
    end
    if (src == SRC_ZERO) poison = 8'd0;
    bnk_wr_issue_valid = 1;
    bnk_wr_issue_wbl = line;
    bnk_wr_issue_mask = mask;
    col_wsrc = $urandom;
    col_poison = $urandom;
    if (ecc) begin
      col_wsrc = src;
      col_poison = poison;
    end
    for (int beat = 0; beat < burst; beat++) begin
      at = cycle + wdlat + beat;
      strb = mask[beat*16+:16];
      if (ecc && src == SRC_SCRUB && scrub_wb_stale) strb = '0;
      case (src)
        SRC_ECCWB: data = eccwb_mem[line][beat];
        SRC_SCRUB: data = scrub_model[beat];
        SRC_ZERO: data = '0;
        default: data = wb_mem[line][beat];
      endcase
      wstrb = strb;
      en = 2'b00;
      bad = 2'b00;
      if (ecc && src == SRC_ZERO) begin
        wstrb = '1;
        en = 2'b11;
      end else if (ecc && src != SRC_ECCWB) begin
        for (int k = 0; k < 2; k++) begin
          en[k] = |strb[k*8+:8];
          bad[k] = en[k] && !(&strb[k*8+:8]);
          wstrb[k*8+:8] = {8{en[k]}};
        end
      end
      if (ecc && src != SRC_ECCWB)
        for (int b = 0; b < 16; b++) if (!strb[b]) data[b*8+:8] = 8'h00;
      for (int k = 0; k < 2; k++) begin
        chk[k*8+:8] = model_check(data[k*64+:64]);
        if (bad[k] || poison[beat*2+k]) chk[k*8+:8] ^= POISON_SPEC;
      end
      exp_valid[at] = 1;
      exp_data[at] = data;
      exp_mask[at] = ~wstrb;
      exp_chk[at] = ecc && src != SRC_ECCWB;
      exp_chk_en[at] = en;
      exp_chk_data[at] = chk;
      exp_chk_beat[at] = beat;
      exp_chk_last[at] = (beat == burst - 1);
    end
    if (!ecc || src == SRC_PORT) free_queue.push_back(line);
    if (ecc && src == SRC_SCRUB) scrub_wb_expected++;
  endtask

  task automatic run(input int wdlat, input bit bl32, input int writes, input int max_gap, input bit ecc);
    int burst;
    int gap;
    $display("tb_dp: WDLAT %0d, %0s, %0d writes, ECC %0s", wdlat, bl32 ? "BL32" : "BL16", writes,
             ecc ? "on" : "off");
    csr_tim_act[29*16+:16] = wdlat;
    csr_bl32 = bl32;
    csr_ecc_en = ecc;
    burst = bl32 ? 4 : 2;
    for (int w = 0; w < writes; w++) begin
      @(negedge clk);
      issue_write(wdlat, burst, ecc, ecc ? 2'($urandom % 4) : SRC_PORT);
      gap = burst + ((w % 3 == 0) ? 0 : ($urandom % (max_gap + 1)));
      @(negedge clk);
      bnk_wr_issue_valid = 0;
      repeat (gap - 2) @(negedge clk);
    end
    repeat (wdlat + 8) @(negedge clk);
    check(exp_valid.size() == 0, "every beat presented");
    check(free_queue.size() == 0, "every line freed");
    check(scrub_wb_seen == scrub_wb_expected, "one scrub write-back end per scrub write");
  endtask

  // Check-byte FIFO model, pushed by the test and popped by the design
  typedef struct {
    reg [63:0] data;
    reg [27:0] laddr;
    reg [2:0] port;
  } chk_entry_t;
  chk_entry_t chk_queue[$];

  always @(posedge clk) if (rst_n && dp_chk_pop) begin
    check(chk_queue.size() > 0, "pop of a non-empty check FIFO");
    if (chk_queue.size() > 0) void'(chk_queue.pop_front());
  end

  always @(negedge clk) begin
    ecc_chk_valid = chk_queue.size() > 0;
    if (chk_queue.size() > 0) begin
      ecc_chk_data  = chk_queue[0].data;
      ecc_chk_laddr = chk_queue[0].laddr;
      ecc_chk_port  = chk_queue[0].port;
    end else begin
      ecc_chk_data  = {$urandom, $urandom};
      ecc_chk_laddr = $urandom;
      ecc_chk_port  = $urandom;
    end
  end

  // Parent write entries of RMW fills
  reg [6:0] parent_wbl[0:31];
  reg [63:0] parent_mask[0:31];
  always @(*) begin
    txq_rmw_wbl  = parent_wbl[dp_rmw_idx];
    txq_rmw_mask = parent_mask[dp_rmw_idx];
  end

  // Read-side expectations for the cycle after a beat
  reg rd_exp_valid;
  reg [6:0] rd_exp_line;
  reg [1:0] rd_exp_beat;
  reg [127:0] rd_exp_data;
  reg rd_exp_err;
  reg rd_exp_cycle;
  reg fill_exp_valid;
  reg [3:0] fill_exp_line;
  reg [127:0] fill_exp_raw;
  reg fill_exp_err;
  reg [1:0] log_exp_valid;
  reg [1:0] log_exp_ue;
  reg [15:0] log_exp_syn;
  reg [28:0] log_exp_addr;
  reg [2:0] log_exp_port;
  reg [1:0] log_exp_src;

  always @(negedge clk) begin
    if (rst_n) begin
      check(dp_rb_wr_valid == rd_exp_valid, "return-buffer write valid");
      if (rd_exp_valid) check(dp_rb_wr_line == rd_exp_line && dp_rb_wr_beat == rd_exp_beat &&
                              dp_rb_wr_data == rd_exp_data && dp_rb_wr_err == rd_exp_err, "return-buffer fields");
      check(dp_rd_cycle == rd_exp_cycle, "read cycle pulse");
      check(dp_fill_valid == fill_exp_valid, "fill valid");
      if (fill_exp_valid) check(dp_fill_line == fill_exp_line && dp_fill_beat == rd_exp_beat &&
                                dp_fill_data == fill_exp_raw && dp_fill_err == fill_exp_err, "fill fields");
      check(dp_err_valid == log_exp_valid, "log event valid");
      for (int k = 0; k < 2; k++) begin
        if (log_exp_valid[k]) begin
          check(dp_err_ue[k] == log_exp_ue[k] && dp_err_syndrome[k*8+:8] == log_exp_syn[k*8+:8],
                "log event type and syndrome");
          check(dp_err_beat_addr == log_exp_addr && dp_err_port == log_exp_port &&
                dp_err_src == log_exp_src, "log event address, port and source");
        end
      end
    end
  end

  // Scrub and RMW results, checked in order
  typedef struct {
    reg [7:0] ce;
    reg [7:0] ue;
  } scrub_res_t;
  scrub_res_t scrub_queue[$];
  typedef struct {
    reg [6:0] line;
    reg [1:0] beat;
    reg [127:0] data;
    reg [15:0] strb;
  } merge_beat_t;
  merge_beat_t merge_queue[$];
  typedef struct {
    reg [4:0] idx;
    reg [7:0] poison;
  } rmw_res_t;
  rmw_res_t rmw_queue[$];

  always @(negedge clk) begin
    if (rst_n) begin
      if (dp_scrub_rd_done) begin
        check(scrub_queue.size() > 0, "expected scrub result");
        if (scrub_queue.size() > 0) begin
          check(dp_scrub_rd_ce == scrub_queue[0].ce && dp_scrub_rd_ue == scrub_queue[0].ue,
                "scrub corrected and uncorrectable words");
          void'(scrub_queue.pop_front());
        end
      end
      // The handshake decided here completes at the next rising edge
      axi_wb_wr_ready = ($urandom % 4) != 0;
      if (dp_wb_wr_valid && axi_wb_wr_ready) begin
        check(merge_queue.size() > 0, "expected merge beat");
        if (merge_queue.size() > 0) begin
          check(dp_wb_wr_line == merge_queue[0].line && dp_wb_wr_beat == merge_queue[0].beat &&
                dp_wb_wr_strb == merge_queue[0].strb, "merge beat line and strobes");
          if (fail_count < 3 && !(dp_wb_wr_line == merge_queue[0].line && dp_wb_wr_beat == merge_queue[0].beat))
            $display("  merge line %0d beat %0d, expected line %0d beat %0d, %0d queued", dp_wb_wr_line,
                     dp_wb_wr_beat, merge_queue[0].line, merge_queue[0].beat, merge_queue.size());
          for (int b = 0; b < 16; b++)
            if (merge_queue[0].strb[b]) check(dp_wb_wr_data[b*8+:8] == merge_queue[0].data[b*8+:8], "merge byte");
          void'(merge_queue.pop_front());
        end
      end
      if (dp_rmw_done_valid) begin
        check(rmw_queue.size() > 0, "expected merge completion");
        if (rmw_queue.size() > 0) begin
          check(dp_rmw_done_idx == rmw_queue[0].idx && dp_rmw_done_poison == rmw_queue[0].poison,
                "merge completion and poison");
          void'(rmw_queue.pop_front());
        end
      end
    end
  end

  // Counts of injected cases
  int n_clean = 0;
  int n_single = 0;
  int n_double = 0;
  int n_poison = 0;

  // One burst of read data with chosen errors. err_mode per word: 0 none, 1 single data bit,
  // 2 single check bit, 3 double bit, 4 poisoned check byte.
  task automatic read_burst(input bit ecc, input bit bl32, input [1:0] kind, input [6:0] payload,
                            input int err_pct);
    int burst;
    reg [127:0] orig[0:3];
    reg [127:0] sent[0:3];
    reg [63:0] chk;
    reg [63:0] chk_sent;
    reg [7:0] syn[0:7];
    reg [7:0] ce;
    reg [7:0] ue;
    reg [7:0] poison;
    reg [7:0] fixable;
    reg [63:0] pmask;
    reg [2:0] port;
    reg [27:0] laddr;
    reg phy_err[0:3];
    int mode;
    int pos_a;
    int pos_b;
    chk_entry_t entry;
    merge_beat_t mb;
    rmw_res_t rr;
    scrub_res_t sr;
    burst = bl32 ? 4 : 2;
    laddr = {$urandom} & (bl32 ? 28'hFFF_FFFE : 28'hFFF_FFFF);
    port = $urandom;
    ce = 0;
    ue = 0;
    poison = 0;
    for (int beat = 0; beat < 4; beat++) begin
      orig[beat] = {$urandom, $urandom, $urandom, $urandom};
      sent[beat] = orig[beat];
      phy_err[beat] = ($urandom % 50) == 0;
    end
    for (int word = 0; word < 8; word++) begin
      chk[word*8+:8] = model_check(orig[word/2][(word%2)*64+:64]);
      chk_sent[word*8+:8] = chk[word*8+:8];
      syn[word] = 8'd0;
      mode = (($urandom % 100) < err_pct) ? 1 + ($urandom % 4) : 0;
      fixable[word] = mode < 3;
      case (mode)
        1: begin
          pos_a = $urandom % 64;
          sent[word/2][(word%2)*64+pos_a] ^= 1'b1;
          syn[word] = code_column(pos_a);
          n_single++;
        end
        2: begin
          pos_a = $urandom % 8;
          chk_sent[word*8+pos_a] ^= 1'b1;
          syn[word] = code_column(64 + pos_a);
          n_single++;
        end
        3: begin
          pos_a = $urandom % 72;
          do pos_b = $urandom % 72; while (pos_b == pos_a);
          if (pos_a < 64) sent[word/2][(word%2)*64+pos_a] ^= 1'b1;
          else chk_sent[word*8+pos_a-64] ^= 1'b1;
          if (pos_b < 64) sent[word/2][(word%2)*64+pos_b] ^= 1'b1;
          else chk_sent[word*8+pos_b-64] ^= 1'b1;
          syn[word] = code_column(pos_a) ^ code_column(pos_b);
          n_double++;
        end
        4: begin
          chk_sent[word*8+:8] ^= POISON_SPEC;
          syn[word] = POISON_SPEC;
          n_poison++;
        end
        default: n_clean++;
      endcase
      if (word < burst * 2 && !phy_err[word/2]) begin
        if (mode == 1 || mode == 2) ce[word] = 1;
        if (mode == 3 || mode == 4) ue[word] = 1;
      end
      if (word < burst * 2 && phy_err[word/2]) ue[word] = 1;
    end
    if (ecc) begin
      entry.data = chk_sent;
      entry.laddr = laddr;
      entry.port = port;
      chk_queue.push_back(entry);
    end
    if (kind == KIND_INT && !payload[6]) begin
      parent_wbl[payload[4:0]] = $urandom;
      pmask = {$urandom, $urandom};
      for (int word = 0; word < 8; word++) if ($urandom % 3 == 0) pmask[word*8+:8] = 8'hFF;
      parent_mask[payload[4:0]] = pmask;
    end
    for (int beat = 0; beat < burst; beat++) begin
      @(negedge clk);
      phy_rd_beat_valid = 1;
      phy_rd_beat_tag = {kind, payload};
      phy_rd_beat_idx = beat;
      phy_rd_beat_data = sent[beat];
      phy_rd_beat_err = phy_err[beat];
      @(posedge clk);
      rd_exp_valid = kind == KIND_PORT;
      rd_exp_line = payload;
      rd_exp_beat = beat;
      rd_exp_err = phy_err[beat] || (ecc && (ue[beat*2] || ue[beat*2+1]));
      rd_exp_cycle = !phy_err[beat];
      fill_exp_valid = ecc && kind == KIND_FILL;
      fill_exp_line = payload[3:0];
      fill_exp_raw = sent[beat];
      fill_exp_err = phy_err[beat];
      // Corrected words come back as written, uncorrectable ones as read
      rd_exp_data = sent[beat];
      if (ecc) begin
        for (int k = 0; k < 2; k++) if (fixable[beat*2+k]) rd_exp_data[k*64+:64] = orig[beat][k*64+:64];
      end
      log_exp_valid = 2'b00;
      for (int k = 0; k < 2; k++) begin
        log_exp_valid[k] = ecc && !phy_err[beat] && (kind == KIND_PORT || kind == KIND_INT) && syn[beat*2+k] != 0;
        log_exp_ue[k] = ue[beat*2+k];
        log_exp_syn[k*8+:8] = syn[beat*2+k];
      end
      log_exp_addr = {laddr[27:1], laddr[0] | beat[1], beat[0]};
      log_exp_port = kind == KIND_PORT ? port : 3'd0;
      log_exp_src = kind == KIND_PORT ? 2'd0 : payload[6] ? 2'd2 : 2'd1;
      if (ecc && kind == KIND_INT && payload[6]) scrub_model[beat] = rd_exp_data;
      if (ecc && kind == KIND_INT && !payload[6]) begin
        mb.line = parent_wbl[payload[4:0]];
        mb.beat = beat;
        mb.data = rd_exp_data;
        mb.strb = ~parent_mask[payload[4:0]][beat*16+:16];
        merge_queue.push_back(mb);
        for (int k = 0; k < 2; k++)
          if (ue[beat*2+k] && !(&parent_mask[payload[4:0]][(beat*2+k)*8+:8])) poison[beat*2+k] = 1;
      end
    end
    if (ecc && kind == KIND_INT && payload[6]) begin
      sr.ce = ce;
      sr.ue = ue;
      scrub_queue.push_back(sr);
    end
    if (ecc && kind == KIND_INT && !payload[6]) begin
      rr.idx = payload[4:0];
      rr.poison = poison;
      rmw_queue.push_back(rr);
    end
  endtask

  function automatic bit rmw_busy(input [4:0] idx);
    foreach (rmw_queue[i]) if (rmw_queue[i].idx == idx) return 1;
    return 0;
  endfunction

  task automatic idle_read(input int cycles);
    repeat (cycles) begin
      @(negedge clk);
      phy_rd_beat_valid = 0;
      phy_rd_beat_tag = $urandom;
      phy_rd_beat_data = {$urandom, $urandom, $urandom, $urandom};
      @(posedge clk);
      rd_exp_valid = 0;
      rd_exp_cycle = 0;
      fill_exp_valid = 0;
      log_exp_valid = 0;
    end
  endtask

  task automatic read_run(input bit ecc, input bit bl32, input int bursts, input int err_pct);
    reg [1:0] kind;
    reg [6:0] payload;
    $display("tb_dp: %0d read bursts, %0s, ECC %0s, %0d%% words with errors", bursts,
             bl32 ? "BL32" : "BL16", ecc ? "on" : "off", err_pct);
    csr_ecc_en = ecc;
    csr_bl32 = bl32;
    for (int r = 0; r < bursts; r++) begin
      kind = $urandom % 4;
      if (kind == KIND_MRR) kind = KIND_PORT;
      payload = $urandom;
      if (kind == KIND_INT && payload[6]) payload[5:0] = 0;
      // A parent entry stays put until its merge is reported
      if (kind == KIND_INT && !payload[6]) begin
        while (rmw_busy(payload[4:0])) payload[4:0] = $urandom;
        payload[5] = 1'b0;
      end
      read_burst(ecc, bl32, kind, payload, err_pct);
      if ($urandom % 3 == 0) idle_read($urandom % 3);
    end
    idle_read(20);
    check(chk_queue.size() == 0, "every check-byte entry popped");
    check(scrub_queue.size() == 0, "every scrub result seen");
    check(merge_queue.size() == 0 && rmw_queue.size() == 0, "every merge beat written and reported");
  endtask

  integer seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_dp: seed %0d", seed);
    rst_n = 0;
    bnk_wr_issue_valid = 0;
    bnk_wr_issue_wbl = 0;
    bnk_wr_issue_mask = 0;
    col_wsrc = 0;
    col_poison = 0;
    csr_tim_act = '0;
    csr_bl32 = 1;
    csr_ecc_en = 0;
    phy_rd_beat_valid = 0;
    phy_rd_beat_data = 0;
    phy_rd_beat_tag = 0;
    phy_rd_beat_idx = 0;
    phy_rd_beat_err = 0;
    axi_wb_wr_ready = 1;
    scrub_wb_stale = 0;
    rd_exp_valid = 0;
    rd_exp_cycle = 0;
    fill_exp_valid = 0;
    log_exp_valid = 0;
    for (int i = 0; i < 32; i++) begin
      parent_wbl[i] = 0;
      parent_mask[i] = 0;
    end
    for (int beat = 0; beat < 4; beat++) begin
      scrub_model[beat] = 0;
      eccwb_mem[0][beat] = {$urandom, $urandom, $urandom, $urandom};
      eccwb_mem[1][beat] = {$urandom, $urandom, $urandom, $urandom};
    end
    repeat (3) @(negedge clk);
    rst_n = 1;

    // ECC off, as before
    run(7, 1, 200, 0, 0);
    run(7, 1, 200, 5, 0);
    run(4, 0, 200, 0, 0);
    run(17, 1, 200, 2, 0);
    read_run(0, 1, 400, 0);
    read_run(0, 0, 200, 0);

    // ECC on: decode, fills, scrub and RMW beats, then writes of every source
    read_run(1, 1, 600, 0);
    read_run(1, 1, 800, 25);
    read_run(1, 0, 600, 25);
    read_run(1, 1, 1, 0);
    csr_bl32 = 1;
    read_burst(1, 1, KIND_INT, 7'h40, 30);
    idle_read(4);
    run(7, 1, 300, 0, 1);
    run(4, 0, 300, 0, 1);
    run(17, 1, 200, 3, 1);
    run(5, 0, 200, 4, 1);
    $display("tb_dp: scrub write-backs cancelled by a newer write");
    scrub_wb_stale = 1;
    run(7, 1, 200, 2, 1);
    run(4, 0, 200, 0, 1);
    scrub_wb_stale = 0;
    $display("tb_dp: %0d clean, %0d single-bit, %0d double-bit and %0d poisoned words injected",
             n_clean, n_single, n_double, n_poison);
    check(n_single > 100 && n_double > 100 && n_poison > 100, "every error kind injected");

    repeat (3) @(negedge clk);
    $display("%0d passed, %0d failed", pass_count, fail_count);
    if (fail_count != 0) $fatal(1, "tb_dp failed");
    $finish;
  end

  // Stop a run that no longer makes progress: the cycle watchdog fails the test
  int unsigned wd_cycles = 0;
  int unsigned wd_limit = 60000;
  initial begin
    if ($value$plusargs("max_cycles=%d", wd_limit)) $display("tb_dp: cycle watchdog at %0d cycles", wd_limit);
  end
  always @(posedge clk) begin
    wd_cycles <= wd_cycles + 1;
    if (wd_cycles == wd_limit) begin
      $display("0 passed, 1 failed");
      $fatal(1, "tb_dp: cycle watchdog expired after %0d cycles", wd_limit);
    end
  end
  final $display("tb_dp: %0d cycles", wd_cycles);

endmodule
