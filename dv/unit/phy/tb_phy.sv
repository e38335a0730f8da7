// PHY unit testbench

module tb_phy;

  `include "ard_defs.vh"

  // Command codes used by the stimulus
  localparam int NROWCMD = 5;
  localparam int MAXCYC = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic [1:0] bnk_slot_valid;
  logic [7:0] bnk_slot_code;
  logic [1:0] bnk_slot_rank;
  logic [7:0] bnk_slot_bank;
  logic [35:0] bnk_slot_row;
  logic [11:0] bnk_slot_col;
  logic [1:0] bnk_slot_ap;
  logic [17:0] bnk_slot_tag;
  logic seq_own;
  logic seq_cmd_valid;
  logic [3:0] seq_cmd_code;
  logic [0:0] seq_cmd_rank;
  logic [7:0] seq_cmd_ma;
  logic [7:0] seq_cmd_op;
  logic dp_wr_valid;
  logic [127:0] dp_wr_data;
  logic [15:0] dp_wr_mask;
  logic [ARD_TIM_BUS_W-1:0] csr_tim_act;
  logic [1:0] csr_bank_org;
  logic csr_bl32;
  logic phy_rd_valid;
  logic [127:0] phy_rd_data;

  wire [1:0] phy_cmd_valid;
  wire [7:0] phy_cmd_code;
  wire [1:0] phy_cmd_rank;
  wire [3:0] phy_cmd_bg;
  wire [7:0] phy_cmd_ba;
  wire [35:0] phy_cmd_row;
  wire [11:0] phy_cmd_col;
  wire [1:0] phy_cmd_ap;
  wire [1:0] phy_cmd_bl32;
  wire [15:0] phy_cmd_ma;
  wire [15:0] phy_cmd_op;
  wire phy_wr_valid;
  wire [127:0] phy_wr_data;
  wire [15:0] phy_wr_mask;
  wire phy_rd_beat_valid;
  wire [127:0] phy_rd_beat_data;
  wire [8:0] phy_rd_beat_tag;
  wire [1:0] phy_rd_beat_idx;
  wire phy_rd_beat_err;
  wire phy_mrr_valid;
  wire [7:0] phy_mrr_data;
  wire phy_fault;
  wire phy_rd_idle;
  logic seq_freq_req = 1'b0;
  logic [1:0] seq_freq_set = 2'd0;
  logic phy_freq_ack = 1'b0;
  wire phy_freq_req;
  wire [1:0] phy_freq_set;
  wire phy_freq_ack_q;

  ard_phy dut (
      .clk(clk),
      .rst_n(rst_n),
      .bnk_slot_valid(bnk_slot_valid),
      .bnk_slot_code(bnk_slot_code),
      .bnk_slot_rank(bnk_slot_rank),
      .bnk_slot_bank(bnk_slot_bank),
      .bnk_slot_row(bnk_slot_row),
      .bnk_slot_col(bnk_slot_col),
      .bnk_slot_ap(bnk_slot_ap),
      .bnk_slot_tag(bnk_slot_tag),
      .seq_own(seq_own),
      .seq_cmd_valid(seq_cmd_valid),
      .seq_cmd_code(seq_cmd_code),
      .seq_cmd_rank(seq_cmd_rank),
      .seq_cmd_ma(seq_cmd_ma),
      .seq_cmd_op(seq_cmd_op),
      .dp_wr_valid(dp_wr_valid),
      .dp_wr_data(dp_wr_data),
      .dp_wr_mask(dp_wr_mask),
      .csr_tim_act(csr_tim_act),
      .csr_bank_org(csr_bank_org),
      .csr_bl32(csr_bl32),
      .phy_rd_valid(phy_rd_valid),
      .phy_rd_data(phy_rd_data),
      .phy_cmd_valid(phy_cmd_valid),
      .phy_cmd_code(phy_cmd_code),
      .phy_cmd_rank(phy_cmd_rank),
      .phy_cmd_bg(phy_cmd_bg),
      .phy_cmd_ba(phy_cmd_ba),
      .phy_cmd_row(phy_cmd_row),
      .phy_cmd_col(phy_cmd_col),
      .phy_cmd_ap(phy_cmd_ap),
      .phy_cmd_bl32(phy_cmd_bl32),
      .phy_cmd_ma(phy_cmd_ma),
      .phy_cmd_op(phy_cmd_op),
      .phy_wr_valid(phy_wr_valid),
      .phy_wr_data(phy_wr_data),
      .phy_wr_mask(phy_wr_mask),
      .phy_rd_beat_valid(phy_rd_beat_valid),
      .phy_rd_beat_data(phy_rd_beat_data),
      .phy_rd_beat_tag(phy_rd_beat_tag),
      .phy_rd_beat_idx(phy_rd_beat_idx),
      .phy_rd_beat_err(phy_rd_beat_err),
      .phy_mrr_valid(phy_mrr_valid),
      .phy_mrr_data(phy_mrr_data),
      .phy_fault(phy_fault),
      .phy_rd_idle(phy_rd_idle),
      .seq_freq_req(seq_freq_req),
      .seq_freq_set(seq_freq_set),
      .phy_freq_ack(phy_freq_ack),
      .phy_freq_req(phy_freq_req),
      .phy_freq_set(phy_freq_set),
      .phy_freq_ack_q(phy_freq_ack_q)
  );

  always #5 clk = ~clk;

  int unsigned seed;
  int unsigned rnd_state = 32'h1234_5677;

  // Seeded generator shared by every process
  function automatic int unsigned rnd();
    rnd_state ^= rnd_state << 13;
    rnd_state ^= rnd_state >> 17;
    rnd_state ^= rnd_state << 5;
    return rnd_state;
  endfunction
  int passed = 0;
  int failed = 0;

  // Cycle count, advanced at each falling edge
  int cyc = 0;

  // Expected slot contents, indexed by the cycle they appear on the PHY
  logic [1:0] exp_valid[int];
  logic [7:0] exp_code[int];
  logic [1:0] exp_rank[int];
  logic [3:0] exp_bg[int];
  logic [7:0] exp_ba[int];
  logic [35:0] exp_row[int];
  logic [11:0] exp_col[int];
  logic [1:0] exp_ap[int];
  logic [1:0] exp_bl32[int];
  logic [15:0] exp_ma[int];
  logic [15:0] exp_op[int];
  logic exp_wr_valid[int];
  logic [127:0] exp_wr_data[int];
  logic [15:0] exp_wr_mask[int];

  // Tags are not visible at the PHY, so remember them by issue cycle
  logic [8:0] tag_at[int];

  // Device side: beats due per cycle and what was sent
  bit due_beat[int];
  bit sent_beat[int];
  logic [127:0] sent_data[int];

  // Reference reads in issue order
  typedef struct {
    int issue;
    logic [8:0] tag;
    bit mrr;
    int beats;
    int next_beat;
    bit era;
    int fault_at;
  } read_t;
  read_t reads[$];

  // Stimulus controls
  int rdlat = 17;
  bit traffic_on = 0;
  bit reads_on = 1;
  bit seq_phase = 0;
  int col_gap = 0;
  int last_rd = 0;
  bit era = 0;
  int fault_events = 0;
  int fault_pulses = 0;
  int drop_at = -1;
  int quiet_at = -1;
  int stray_at = -1;
  int shift_at = -1;
  int good_beats = 0;
  int err_beats = 0;
  int mrr_values = 0;
  int cmd_checks = 0;
  bit wr_on = 0;
  bit cmd_seen = 0;
  int reset_checks = 0;

  task automatic check(input bit cond, input string what);
    if (cond) begin
      passed++;
    end else begin
      failed++;
      $error("cycle %0d: %s", cyc, what);
    end
  endtask

  function automatic logic [1:0] split_bg(input logic [3:0] bank, input logic [1:0] org);
    return (org == 2'd2) ? bank[1:0] : 2'd0;
  endfunction

  function automatic logic [3:0] split_ba(input logic [3:0] bank, input logic [1:0] org);
    if (org == 2'd2) return {2'b00, bank[3:2]};
    if (org == 2'd1) return bank;
    return {1'b0, bank[2:0]};
  endfunction

  function automatic bit is_col(input logic [3:0] code);
    return (code == ARD_CMD_RD) || (code == ARD_CMD_WR) || (code == ARD_CMD_MWR);
  endfunction

  // Set the read latency in the active timing set
  task automatic set_rdlat(input int value);
    rdlat = value;
    csr_tim_act = '0;
    csr_tim_act[ARD_T_RDLAT*ARD_TIM_W+:ARD_TIM_W] = 16'(value);
  endtask

  // Drive one slot's expected fields
  task automatic expect_slot(input int at, input int slot, input bit valid, input logic [3:0] code,
                             input logic rank, input logic [3:0] bank, input logic [17:0] row,
                             input logic [5:0] col, input bit ap, input logic [7:0] ma,
                             input logic [7:0] op, input bit from_seq);
    exp_valid[at][slot] = valid;
    exp_code[at][slot*4+:4] = code;
    exp_rank[at][slot] = rank;
    exp_bg[at][slot*2+:2] = from_seq ? 2'd0 : split_bg(bank, csr_bank_org);
    exp_ba[at][slot*4+:4] = from_seq ? 4'd0 : split_ba(bank, csr_bank_org);
    exp_row[at][slot*18+:18] = from_seq ? 18'd0 : row;
    exp_col[at][slot*6+:6] = from_seq ? 6'd0 : col;
    exp_ap[at][slot] = !from_seq && ap && is_col(code);
    exp_bl32[at][slot] = !from_seq && csr_bl32 && is_col(code);
    exp_ma[at][slot*8+:8] = from_seq ? ma : 8'd0;
    exp_op[at][slot*8+:8] = from_seq ? op : 8'd0;
  endtask

  // Drive the inputs of cycle cyc
  always @(negedge clk) begin
    logic [3:0] code;
    logic [3:0] bank;
    logic [17:0] row;
    logic [5:0] col;
    logic [8:0] tag;
    logic rank;
    bit ap;
    bit col_used;
    int burst;
    cyc++;

    // Hold every command and write output at zero from reset to the first command
    if (!cmd_seen) begin
      reset_checks++;
      check(
          phy_cmd_valid == '0 && phy_cmd_code == '0 && phy_cmd_rank == '0 &&
                phy_cmd_bg == '0 && phy_cmd_ba == '0 && phy_cmd_row == '0 && phy_cmd_col == '0 &&
                phy_cmd_ap == '0 && phy_cmd_bl32 == '0 && phy_cmd_ma == '0 && phy_cmd_op == '0 &&
                phy_wr_valid == 1'b0,
          $sformatf(
          "outputs not zero before the first command (rst_n %b, valid %b, bg %h, ba %h, wr %b)",
          rst_n,
          phy_cmd_valid,
          phy_cmd_bg,
          phy_cmd_ba,
          phy_wr_valid
          ));
    end

    bnk_slot_valid = '0;
    bnk_slot_code = '0;
    bnk_slot_rank = '0;
    bnk_slot_bank = '0;
    bnk_slot_row = '0;
    bnk_slot_col = '0;
    bnk_slot_ap = '0;
    bnk_slot_tag = '0;
    seq_cmd_valid = 1'b0;
    seq_cmd_code = '0;
    seq_cmd_rank = '0;
    seq_cmd_ma = '0;
    seq_cmd_op = '0;
    exp_valid[cyc+1] = '0;
    exp_code[cyc+1] = '0;
    exp_rank[cyc+1] = '0;
    exp_bg[cyc+1] = '0;
    exp_ba[cyc+1] = '0;
    exp_row[cyc+1] = '0;
    exp_col[cyc+1] = '0;
    exp_ap[cyc+1] = '0;
    exp_bl32[cyc+1] = '0;
    exp_ma[cyc+1] = '0;
    exp_op[cyc+1] = '0;
    if (col_gap > 0) col_gap--;

    // Random slot traffic from the bank unit
    if (rst_n && traffic_on && !seq_phase) begin
      col_used = 1'b0;
      // Keep reads close together after a fault so the path stays busy until the drain
      if (col_gap == 0 && ((rnd() % 100) < 45 || (era && cyc - last_rd >= 4))) begin
        code = ((reads_on && (rnd() % 100) < 60) || era) ? ARD_CMD_RD :
            (((rnd() % 2) == 0) ? ARD_CMD_WR : ARD_CMD_MWR);
        if (code == ARD_CMD_RD) last_rd = cyc;
        bank = 4'(rnd());
        if (csr_bank_org == 2'd0) bank[3] = 1'b0;
        row = 18'(rnd());
        col = 6'(rnd());
        rank = 1'(rnd());
        ap = 1'(rnd());
        tag = {ARD_TAG_PORT, 7'(rnd())};
        bnk_slot_valid[0] = 1'b1;
        bnk_slot_code[3:0] = code;
        bnk_slot_rank[0] = rank;
        bnk_slot_bank[3:0] = bank;
        bnk_slot_row[17:0] = row;
        bnk_slot_col[5:0] = col;
        bnk_slot_ap[0] = ap;
        bnk_slot_tag[8:0] = tag;
        if (code == ARD_CMD_RD) tag_at[cyc+1] = tag;
        expect_slot(cyc + 1, 0, 1'b1, code, rank, bank, row, col, ap, 8'd0, 8'd0, 1'b0);
        burst = csr_bl32 ? 4 : 2;
        col_gap = burst + int'(rnd() % 3);
        col_used = 1'b1;
      end
      if ((rnd() % 100) < 30) begin
        case (rnd() % NROWCMD)
          0: code = ARD_CMD_ACT;
          1: code = ARD_CMD_PRE;
          2: code = ARD_CMD_PREA;
          3: code = ARD_CMD_REFAB;
          default: code = ARD_CMD_REFPB;
        endcase
        bank = 4'(rnd());
        if (csr_bank_org == 2'd0) bank[3] = 1'b0;
        row  = 18'(rnd());
        rank = 1'(rnd());
        ap   = 1'(rnd());
        if (col_used) begin
          bnk_slot_valid[1] = 1'b1;
          bnk_slot_code[7:4] = code;
          bnk_slot_rank[1] = rank;
          bnk_slot_bank[7:4] = bank;
          bnk_slot_row[35:18] = row;
          bnk_slot_col[11:6] = 6'(rnd());
          bnk_slot_ap[1] = ap;
          bnk_slot_tag[17:9] = 9'(rnd());
          expect_slot(cyc + 1, 1, 1'b1, code, rank, bank, row, bnk_slot_col[11:6], ap, 8'd0, 8'd0,
                      1'b0);
        end else begin
          bnk_slot_valid[0] = 1'b1;
          bnk_slot_code[3:0] = code;
          bnk_slot_rank[0] = rank;
          bnk_slot_bank[3:0] = bank;
          bnk_slot_row[17:0] = row;
          bnk_slot_col[5:0] = 6'(rnd());
          bnk_slot_ap[0] = ap;
          bnk_slot_tag[8:0] = 9'(rnd());
          expect_slot(cyc + 1, 0, 1'b1, code, rank, bank, row, bnk_slot_col[5:0], ap, 8'd0, 8'd0,
                      1'b0);
        end
      end
    end

    // Mode-register commands from the sequencer, with bank slot 1 still in use
    if (rst_n && seq_phase && traffic_on) begin
      if (col_gap == 0 && ((rnd() % 100) < 30 || (era && cyc - last_rd >= 4))) begin
        code = (((rnd() % 2) == 0) || era) ? ARD_CMD_MRR : ARD_CMD_MRW;
        if (code == ARD_CMD_MRR) last_rd = cyc;
        seq_cmd_valid = 1'b1;
        seq_cmd_code = code;
        seq_cmd_rank = 1'(rnd());
        seq_cmd_ma = 8'(rnd());
        seq_cmd_op = 8'(rnd());
        expect_slot(cyc + 1, 0, 1'b1, code, seq_cmd_rank[0], 4'd0, 18'd0, 6'd0, 1'b0, seq_cmd_ma,
                    seq_cmd_op, 1'b1);
        col_gap = 3;
      end
      if ((rnd() % 100) < 20) begin
        bank = 4'(rnd());
        if (csr_bank_org == 2'd0) bank[3] = 1'b0;
        row = 18'(rnd());
        bnk_slot_valid[1] = 1'b1;
        bnk_slot_code[7:4] = ARD_CMD_ACT;
        bnk_slot_rank[1] = 1'b1;
        bnk_slot_bank[7:4] = bank;
        bnk_slot_row[35:18] = row;
        expect_slot(cyc + 1, 1, 1'b1, ARD_CMD_ACT, 1'b1, bank, row, 6'd0, 1'b0, 8'd0, 8'd0, 1'b0);
      end
    end

    // Write data stream
    dp_wr_valid = rst_n && wr_on && ((rnd() % 100) < 40);
    dp_wr_data = {rnd(), rnd(), rnd(), rnd()};
    dp_wr_mask = 16'(rnd());
    exp_wr_valid[cyc+1] = dp_wr_valid;
    exp_wr_data[cyc+1] = dp_wr_data;
    exp_wr_mask[cyc+1] = dp_wr_mask;

    // Device read data, with injected faults
    phy_rd_valid = 1'b0;
    phy_rd_data = {rnd(), rnd(), rnd(), rnd()};
    if (due_beat.exists(cyc)) phy_rd_valid = 1'b1;
    if (cyc == drop_at) begin
      check(due_beat.exists(cyc), "dropped beat was due");
      phy_rd_valid = 1'b0;
      note_fault();
    end
    if (cyc == stray_at) begin
      check(!due_beat.exists(cyc), "stray beat lands on a free cycle");
      phy_rd_valid = 1'b1;
      note_fault();
    end
    if (shift_at >= 0 && cyc >= shift_at && cyc < shift_at + 8) begin
      phy_rd_valid = due_beat.exists(cyc - 1);
      if (cyc == shift_at) note_fault();
    end
    if (phy_rd_valid) begin
      sent_beat[cyc] = 1'b1;
      sent_data[cyc] = phy_rd_data;
    end
    if (bnk_slot_valid != '0 || seq_cmd_valid || dp_wr_valid) cmd_seen = 1'b1;
  end

  // Record a fault against every read already outstanding
  task automatic note_fault();
    fault_events++;
    era = 1'b1;
    foreach (reads[i]) begin
      if (reads[i].fault_at < 0) reads[i].fault_at = cyc;
    end
  endtask

  // Check the PHY side and the read beats
  always @(posedge clk) begin
    read_t head;
    int due;
    bit want_err;
    if (rst_n && cyc > 2) begin
      // Slot packing
      if (exp_valid.exists(cyc)) begin
        cmd_checks++;
        check(phy_cmd_valid == exp_valid[cyc], $sformatf(
              "slot valid %b want %b", phy_cmd_valid, exp_valid[cyc]));
        for (int s = 0; s < 2; s++) begin
          if (exp_valid[cyc][s]) begin
            check(
                phy_cmd_code[s*4+:4] == exp_code[cyc][s*4+:4] &&
                      phy_cmd_rank[s] == exp_rank[cyc][s] &&
                      phy_cmd_bg[s*2+:2] == exp_bg[cyc][s*2+:2] &&
                      phy_cmd_ba[s*4+:4] == exp_ba[cyc][s*4+:4] &&
                      phy_cmd_row[s*18+:18] == exp_row[cyc][s*18+:18] &&
                      phy_cmd_col[s*6+:6] == exp_col[cyc][s*6+:6] &&
                      phy_cmd_ap[s] == exp_ap[cyc][s] && phy_cmd_bl32[s] == exp_bl32[cyc][s] &&
                      phy_cmd_ma[s*8+:8] == exp_ma[cyc][s*8+:8] &&
                      phy_cmd_op[s*8+:8] == exp_op[cyc][s*8+:8],
                $sformatf("slot %0d fields", s));
          end
        end
      end

      // Write data one cycle later
      if (exp_wr_valid.exists(cyc)) begin
        check(phy_wr_valid == exp_wr_valid[cyc], "write valid");
        if (exp_wr_valid[cyc]) begin
          check(phy_wr_data == exp_wr_data[cyc] && phy_wr_mask == exp_wr_mask[cyc],
                "write data and mask");
        end
      end

      // New reads on the PHY become due after the read latency
      for (int s = 0; s < 2; s++) begin
        if (phy_cmd_valid[s] &&
            (phy_cmd_code[s*4+:4] == ARD_CMD_RD || phy_cmd_code[s*4+:4] == ARD_CMD_MRR)) begin
          read_t entry;
          entry.issue = cyc;
          entry.mrr = (phy_cmd_code[s*4+:4] == ARD_CMD_MRR);
          entry.tag = entry.mrr ? {ARD_TAG_MRR, 7'd0} : exp_tag_of(cyc);
          entry.beats = (entry.mrr || !phy_cmd_bl32[s]) ? 2 : 4;
          entry.next_beat = 0;
          entry.era = era;
          entry.fault_at = -1;
          reads.push_back(entry);
          for (int k = 0; k < entry.beats; k++) due_beat[cyc+rdlat+k] = 1'b1;
        end
      end

      // Read beats leave in order with the data of their exact cycle
      if (phy_rd_beat_valid || phy_mrr_valid) begin
        if (reads.size() == 0) begin
          check(1'b0, "beat with no read outstanding");
        end else begin
          head = reads[0];
          due = head.issue + rdlat + head.next_beat;
          want_err = head.era || (head.fault_at >= 0 && due >= head.fault_at);
          if (phy_mrr_valid) begin
            check(head.mrr && head.next_beat == 0, "mode-register value belongs to an MRR");
            if (!want_err) begin
              check(sent_beat.exists(due) && phy_mrr_data == sent_data[due][7:0], $sformatf(
                    "MRR value %h", phy_mrr_data));
              mrr_values++;
            end
            reads.pop_front();
          end else begin
            check(!head.mrr && phy_rd_beat_tag == head.tag && phy_rd_beat_idx == 2'(head.next_beat),
                  $sformatf(
                  "beat tag %h idx %0d want %h idx %0d",
                  phy_rd_beat_tag,
                  phy_rd_beat_idx,
                  head.tag,
                  head.next_beat
                  ));
            check(phy_rd_beat_err == want_err, $sformatf(
                  "beat err %b want %b (issue %0d)", phy_rd_beat_err, want_err, head.issue));
            if (!want_err) begin
              // A good beat leaves exactly one cycle after its due cycle
              check(due == cyc - 1 && sent_beat.exists(due) && phy_rd_beat_data == sent_data[due],
                    $sformatf("beat data or cycle (due %0d)", due));
              good_beats++;
            end else begin
              err_beats++;
            end
            reads[0].next_beat++;
            if (reads[0].next_beat == head.beats) reads.pop_front();
          end
        end
      end

      // MRR entries finish silently after their value
      if (reads.size() != 0 && reads[0].mrr && reads[0].next_beat == 1) reads.pop_front();

      if (phy_fault) fault_pulses++;
    end
  end

  function automatic logic [8:0] exp_tag_of(input int at);
    return tag_at.exists(at) ? tag_at[at] : 9'h1ff;
  endfunction

  // Let every read finish and the path go quiet
  task automatic drain(input string what);
    int guard;
    traffic_on = 0;
    guard = 0;
    while ((reads.size() != 0 || !phy_rd_idle) && guard < 2000) begin
      @(posedge clk);
      guard++;
    end
    repeat (rdlat + 8) @(posedge clk);
    check(reads.size() == 0, $sformatf("%s: all reads complete", what));
    check(phy_rd_idle == 1'b1, $sformatf("%s: read path idle", what));
    era = 1'b0;
  endtask

  task automatic run_phase(input string name, input logic [1:0] org, input bit bl32,
                           input int latency, input int cycles);
    int start_good;
    int start_checks;
    start_good = good_beats;
    start_checks = cmd_checks;
    csr_bank_org = org;
    csr_bl32 = bl32;
    set_rdlat(latency);
    @(posedge clk);
    traffic_on = 1;
    wr_on = 1;
    repeat (cycles) @(posedge clk);
    drain(name);
    $display("tb_phy: %s: %0d good beats, %0d slot cycles checked, %0d passed, %0d failed", name,
             good_beats - start_good, cmd_checks - start_checks, passed, failed);
  endtask

  // Inject one fault in mid-traffic and check the recovery
  task automatic fault_phase(input string name, input int kind);
    int at;
    int faults_before;
    int pulses_before;
    int err_before;
    int good_before;
    faults_before = fault_events;
    pulses_before = fault_pulses;
    err_before = err_beats;
    csr_bank_org = 2'd2;
    csr_bl32 = 1'b1;
    set_rdlat(17);
    @(posedge clk);
    traffic_on = 1;
    wr_on = 1;
    repeat (200) @(posedge clk);

    // Find a target cycle ahead of the traffic
    at = -1;
    for (int tries = 0; tries < 500 && at < 0; tries++) begin
      for (int c = cyc + 3; c < cyc + 40 && at < 0; c++) begin
        if (kind == 0 && due_beat.exists(c)) at = c;
        if (kind == 1 && !due_beat.exists(c)) at = c;
        if (kind == 2 && due_beat.exists(c) && !due_beat.exists(c - 1)) at = c;
      end
      if (at < 0) @(posedge clk);
    end
    check(at >= 0, $sformatf("%s: found a target cycle", name));
    if (kind == 0) drop_at = at;
    if (kind == 1) stray_at = at;
    if (kind == 2) shift_at = at;
    $display("tb_phy: %s: target cycle %0d (now %0d)", name, at, cyc);
    repeat (60) @(posedge clk);
    drain(name);
    drop_at  = -1;
    stray_at = -1;
    shift_at = -1;
    check(fault_events == faults_before + 1, $sformatf("%s: one fault injected", name));
    check(fault_pulses == pulses_before + 1, $sformatf("%s: one fault pulse", name));
    check(err_beats > err_before, $sformatf("%s: reads completed with errors", name));

    // Traffic after recovery is clean again
    good_before = good_beats;
    traffic_on  = 1;
    repeat (300) @(posedge clk);
    drain({name, " recovery"});
    check(fault_pulses == pulses_before + 1, $sformatf("%s: no fault after recovery", name));
    check(good_beats > good_before + 20, $sformatf("%s: good beats after recovery", name));
    $display("tb_phy: %s: %0d error beats, %0d good after recovery, %0d passed, %0d failed", name,
             err_beats - err_before, good_beats - good_before, passed, failed);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rnd_state = seed * 32'h9e37_79b9 + 32'h1234_5677;
    $display("tb_phy: seed %0d", seed);
    bnk_slot_valid = '0;
    seq_own = 1'b0;
    seq_cmd_valid = 1'b0;
    dp_wr_valid = 1'b0;
    phy_rd_valid = 1'b0;
    csr_bank_org = 2'd2;
    csr_bl32 = 1'b1;
    set_rdlat(17);
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (4) @(posedge clk);
    check(phy_rd_idle == 1'b1, "idle after reset");
    check(!cmd_seen && reset_checks >= 7, "outputs checked through reset");

    // Exact-cycle alignment under each organization and burst size
    run_phase("BG BL32 RDLAT 17", 2'd2, 1'b1, 17, 800);
    run_phase("16B BL16 RDLAT 9", 2'd1, 1'b0, 9, 800);
    run_phase("8B BL32 RDLAT 31", 2'd0, 1'b1, 31, 800);
    run_phase("BG BL16 RDLAT 1", 2'd2, 1'b0, 1, 400);

    // Sequencer owns slot 0
    seq_own   = 1'b1;
    seq_phase = 1;
    run_phase("sequencer MRW and MRR", 2'd1, 1'b1, 13, 400);
    seq_phase = 0;
    seq_own   = 1'b0;
    check(mrr_values > 5, "mode-register values returned");

    // Faults in mid-traffic
    fault_phase("dropped beat", 0);
    fault_phase("stray beat", 1);
    fault_phase("late burst", 2);

    // Fault with an MRR outstanding
    seq_own = 1'b1;
    seq_phase = 1;
    csr_bank_org = 2'd1;
    set_rdlat(13);
    traffic_on = 1;
    repeat (100) @(posedge clk);
    stray_at = cyc + 2;
    while (due_beat.exists(stray_at)) stray_at++;
    repeat (40) @(posedge clk);
    drain("fault near MRR");
    stray_at  = -1;
    seq_phase = 0;
    seq_own   = 1'b0;
    check(fault_pulses == 4, "four fault pulses in all");

    // Beats are dropped until the path has been quiet for exactly the read latency
    csr_bank_org = 2'd2;
    set_rdlat(17);
    repeat (5) @(posedge clk);
    quiet_at = cyc + 3;
    stray_at = quiet_at;
    while (cyc <= quiet_at + 2) @(posedge clk);
    check(fault_pulses == 5, "stray beat on an idle path is a fault");
    quiet_at = quiet_at + 17;
    stray_at = quiet_at;
    while (cyc <= quiet_at + 2) @(posedge clk);
    check(fault_pulses == 5, "beat after 16 quiet cycles is dropped");
    quiet_at = quiet_at + 17;
    stray_at = quiet_at;
    while (cyc <= quiet_at + 2) @(posedge clk);
    check(fault_pulses == 5, "beat after 16 quiet cycles is dropped again");
    quiet_at = quiet_at + 18;
    stray_at = quiet_at;
    while (cyc <= quiet_at + 2) @(posedge clk);
    check(fault_pulses == 6, "beat after 17 quiet cycles is a new fault");
    stray_at = -1;
    drain("quiet window");
    $display("tb_phy: quiet window: %0d passed, %0d failed", passed, failed);
    run_phase("clean after faults", 2'd2, 1'b1, 17, 300);

    // Reset in mid-traffic, then idle cycles before traffic resumes
    csr_bank_org = 2'd2;
    csr_bl32 = 1'b1;
    set_rdlat(17);
    traffic_on = 1;
    wr_on = 1;
    repeat (150) @(posedge clk);
    check(reads.size() != 0, "reads outstanding at the mid-run reset");
    #1;
    rst_n = 1'b0;
    traffic_on = 0;
    wr_on = 0;
    cmd_seen = 0;
    reset_checks = 0;
    reads.delete();
    due_beat.delete();
    col_gap = 0;
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;
    repeat (6) @(posedge clk);
    check(phy_rd_idle == 1'b1, "idle after the mid-run reset");
    check(!cmd_seen && reset_checks >= 10, "outputs checked through the mid-run reset");
    $display("tb_phy: mid-run reset: %0d zero checks, %0d passed, %0d failed", reset_checks,
             passed, failed);
    run_phase("after mid-run reset", 2'd2, 1'b1, 17, 300);

    $display("tb_phy: %0d good beats, %0d error beats, %0d MRR values", good_beats, err_beats,
             mrr_values);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_phy failed");
    $finish;
  end

  initial begin
    #(MAXCYC * 10);
    $fatal(1, "tb_phy: timeout");
  end

  // Stop a run that no longer makes progress: the cycle watchdog fails the test
  int unsigned wd_cycles = 0;
  // Frequency handshake: random levels on both sides, each registered once, and the acknowledge passed
  // only while the registered request stands
  logic freq_req_q = 1'b0;
  logic [1:0] freq_set_q = 2'd0;
  logic freq_ack_q = 1'b0;
  int freq_checks = 0;
  always @(negedge clk) begin
    if ((rnd() % 8) == 0) seq_freq_req = !seq_freq_req;
    if ((rnd() % 8) == 0) seq_freq_set = 2'(rnd());
    if ((rnd() % 4) == 0) phy_freq_ack = !phy_freq_ack;
  end
  always @(posedge clk) begin
    if (!rst_n) begin
      check(phy_freq_req === 1'b0, "frequency request low in reset");
      freq_req_q <= 1'b0;
      freq_set_q <= 2'd0;
      freq_ack_q <= 1'b0;
    end else begin
      check(phy_freq_req === freq_req_q && phy_freq_set === freq_set_q &&
            phy_freq_ack_q === freq_ack_q, "frequency handshake registered once each way");
      freq_checks++;
      freq_req_q <= seq_freq_req;
      freq_set_q <= seq_freq_set;
      freq_ack_q <= phy_freq_ack && freq_req_q;
    end
  end

  int unsigned wd_limit = 20000;
  initial begin
    if ($value$plusargs("max_cycles=%d", wd_limit))
      $display("tb_phy: cycle watchdog at %0d cycles", wd_limit);
  end
  always @(posedge clk) begin
    wd_cycles <= wd_cycles + 1;
    if (wd_cycles == wd_limit) begin
      $display("0 passed, 1 failed");
      $fatal(1, "tb_phy: cycle watchdog expired after %0d cycles", wd_limit);
    end
  end
  final $display("tb_phy: %0d cycles", wd_cycles);

endmodule
