// Sequencer unit testbench

module tb_seq;

  `include "ard_defs.vh"
  `include "ard_regs.vh"

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic csr_init_start;
  logic csr_quiesce_req;
  logic [5:0] csr_mrw_count;
  logic [31:0] csr_mrw_entry;
  logic [ARD_TIM_BUS_W-1:0] csr_tim_act;
  logic csr_two_ranks;
  logic phy_init_done;
  logic phy_mrr_valid;
  logic [7:0] phy_mrr_data;
  logic txq_rq_empty;
  logic txq_wq_empty;
  logic bnk_idle;
  logic csr_freq_start = 1'b0;
  logic [1:0] csr_freq_target = 2'd0;
  logic [15:0] csr_freq_timeout = 16'd0;
  logic phy_freq_ack = 1'b0;
  logic bnk_quiet = 1'b1;
  logic ref_owed = 1'b0;

  // Refresh and bank-timer model of the table phases, quiet and empty while off
  logic rm_owed = 1'b0;
  logic rm_near = 1'b0;
  logic rm_quiet = 1'b1;
  logic rm_idle = 1'b1;
  wire seq_freq_busy;
  wire seq_freq_done;
  wire seq_freq_err;
  wire [1:0] seq_freq_cause;
  wire seq_ref_hold;
  wire seq_ref_restart;
  wire seq_running;
  wire seq_init_busy;
  wire seq_quiesced;
  wire seq_init_done;
  wire seq_tim_load;
  wire [1:0] seq_tim_sel;
  wire [4:0] seq_mrw_idx;
  wire seq_mrr_valid;
  wire [7:0] seq_mrr_data;
  wire phy_init_start;
  wire seq_freq_req;
  logic phy_freq_req_q = 1'b0;
  wire phy_freq_req;
  logic seq_freq_ack = 1'b0;
  wire [1:0] phy_freq_set;
  wire seq_own;
  wire seq_cmd_valid;
  wire [3:0] seq_cmd_code;
  wire [0:0] seq_cmd_rank;
  wire [7:0] seq_cmd_ma;
  wire [7:0] seq_cmd_op;

  ard_seq dut (
      .clk(clk),
      .rst_n(rst_n),
      .csr_init_start(csr_init_start),
      .csr_quiesce_req(csr_quiesce_req),
      .csr_mrw_count(csr_mrw_count),
      .csr_mrw_entry(csr_mrw_entry),
      .csr_tim_act(csr_tim_act),
      .csr_two_ranks(csr_two_ranks),
      .csr_freq_start(csr_freq_start),
      .csr_freq_target(csr_freq_target),
      .csr_freq_timeout(csr_freq_timeout),
      .phy_init_done(phy_init_done),
      .phy_freq_ack(seq_freq_ack),
      .phy_mrr_valid(phy_mrr_valid),
      .phy_mrr_data(phy_mrr_data),
      .txq_rq_empty(txq_rq_empty),
      .txq_wq_empty(txq_wq_empty),
      .bnk_idle(bnk_idle && rm_idle),
      .bnk_quiet(bnk_quiet && rm_quiet),
      .ref_owed(ref_owed || rm_owed),
      .ref_interval_near(rm_near),
      .seq_running(seq_running),
      .seq_init_busy(seq_init_busy),
      .seq_quiesced(seq_quiesced),
      .seq_init_done(seq_init_done),
      .seq_tim_load(seq_tim_load),
      .seq_tim_sel(seq_tim_sel),
      .seq_mrw_idx(seq_mrw_idx),
      .seq_mrr_valid(seq_mrr_valid),
      .seq_mrr_data(seq_mrr_data),
      .seq_freq_busy(seq_freq_busy),
      .seq_freq_done(seq_freq_done),
      .seq_freq_err(seq_freq_err),
      .seq_freq_cause(seq_freq_cause),
      .seq_ref_hold(seq_ref_hold),
      .seq_ref_restart(seq_ref_restart),
      .phy_init_start(phy_init_start),
      .seq_freq_req(seq_freq_req),
      .seq_freq_set(phy_freq_set),
      .seq_own(seq_own),
      .seq_cmd_valid(seq_cmd_valid),
      .seq_cmd_code(seq_cmd_code),
      .seq_cmd_rank(seq_cmd_rank),
      .seq_cmd_ma(seq_cmd_ma),
      .seq_cmd_op(seq_cmd_op)
  );

  always #5 clk = ~clk;

  // PHY handshake registers: the request leaves through one and the acknowledge, passed on only
  // while the request stands at the pins, enters through the other
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phy_freq_req_q <= 1'b0;
      seq_freq_ack   <= 1'b0;
    end else begin
      phy_freq_req_q <= seq_freq_req;
      seq_freq_ack   <= phy_freq_ack && phy_freq_req_q;
    end
  end
  assign phy_freq_req = phy_freq_req_q && rst_n;

  int unsigned seed;
  int unsigned rnd_state = 32'h7f4a_7c15;
  int passed = 0;
  int failed = 0;
  int cyc = 0;

  // Seeded generator shared by every process
  function automatic int unsigned rnd();
    rnd_state ^= rnd_state << 13;
    rnd_state ^= rnd_state >> 17;
    rnd_state ^= rnd_state << 5;
    return rnd_state;
  endfunction

  task automatic check(input bit cond, input string what);
    if (cond) begin
      passed++;
    end else begin
      failed++;
      $error("cycle %0d: %s", cyc, what);
    end
  endtask

  // Frequency switch state
  logic [1:0] fq_target;
  int fq_new_sr;
  int fq_loads;
  int fq_ack_delay;
  bit fq_acked;
  bit fq_no_ack;
  int fq_quiet_hold;
  int fq_sre_cyc;
  int fq_req_cyc;
  int fq_load_cyc;
  int fq_srx_cyc = -100000;
  int fq_fall_cyc;
  int fq_ack_cyc;
  logic [1:0] ctrl_set = 2'd0;
  logic [1:0] phy_set = 2'd0;
  int fq_restarts;
  int fq_done;
  int fq_errs;
  logic [1:0] fq_last_cause;
  string fq_seen;

  // Register model: MRW table, timing set 0 and the active copy
  logic [31:0] table_mem[0:31];
  int set0_mrw;
  int set0_mrd;
  int set0_rfcab = 60;
  int set0_xsr = 80;
  int set0_extra[32];
  int fq_rfcab = 0;
  int fq_xsr = 0;
  int fq_interval = 0;
  int set0_interval = 0;
  int rm_next_interval;
  int rm_cur_rfc = 0;
  bit loaded;

  assign csr_mrw_entry = table_mem[seq_mrw_idx];

  always @(posedge clk) begin
    if (seq_tim_load) begin
      ctrl_set <= seq_tim_sel;
      if (seq_freq_busy) begin
        check(seq_tim_sel == fq_target && fq_acked, "a switch loads its target after the acknowledge");
        csr_tim_act[ARD_T_SR*ARD_TIM_W+:ARD_TIM_W] <= 16'(fq_new_sr);
        if (fq_rfcab > 0) begin
          csr_tim_act[ARD_T_RFCAB*ARD_TIM_W+:ARD_TIM_W] <= 16'(fq_rfcab);
          csr_tim_act[ARD_T_XSR*ARD_TIM_W+:ARD_TIM_W] <= 16'(fq_xsr);
          rm_cur_rfc = fq_rfcab;
        end
        if (fq_interval > 0) rm_next_interval <= fq_interval;
        fq_loads++;
      end else begin
        check(seq_tim_sel == 2'd0, "initialization loads set 0");
        csr_tim_act <= '0;
        for (int f = 0; f < 32; f++) csr_tim_act[f*ARD_TIM_W+:ARD_TIM_W] <= 16'(set0_extra[f]);
        csr_tim_act[ARD_T_MRW*ARD_TIM_W+:ARD_TIM_W] <= 16'(set0_mrw);
        csr_tim_act[ARD_T_MRD*ARD_TIM_W+:ARD_TIM_W] <= 16'(set0_mrd);
        csr_tim_act[ARD_T_RFCAB*ARD_TIM_W+:ARD_TIM_W] <= 16'(set0_rfcab);
        csr_tim_act[ARD_T_XSR*ARD_TIM_W+:ARD_TIM_W] <= 16'(set0_xsr);
        rm_cur_rfc = set0_rfcab;
        if (set0_interval > 0) rm_next_interval <= set0_interval;
        loaded <= 1'b1;
      end
    end
  end

  // PHY model: init handshake and mode-register read values
  int init_delay;
  int mrr_due;
  logic [7:0] mrr_value;
  bit init_seen;
  bit phy_done_hold = 1'b0;
  int phy_slow = 0;
  always @(negedge clk) begin
    cyc++;
    phy_mrr_valid = 1'b0;
    if (phy_done_hold && phy_init_done) begin
      init_delay = 0;
    end else if (!phy_init_start) begin
      phy_init_done = 1'b0;
      init_delay = 3 + int'(rnd() % 20) + phy_slow;
    end else if (init_delay > 0) begin
      init_delay--;
    end else begin
      phy_init_done = 1'b1;
    end
    if (mrr_due > 0) begin
      mrr_due--;
      if (mrr_due == 0) begin
        phy_mrr_valid = 1'b1;
        phy_mrr_data  = mrr_value;
      end
    end
  end

  // Longest distance of the timing rules of the interface specification under set 0, with B = 4.
  // The auto-precharge row closes the bank at the latest of RAS, the RD-to-PRE and the WR-to-PRE
  // distances, and its next ACT waits RPPB more.
  function automatic int set0_field(input int f);
    if (f == ARD_T_MRW) return set0_mrw;
    if (f == ARD_T_MRD) return set0_mrd;
    if (f == ARD_T_RFCAB) return set0_rfcab;
    if (f == ARD_T_XSR) return set0_xsr;
    return set0_extra[f];
  endfunction

  function automatic int set0_longest();
    int b = 4;
    int fields[20] = '{ARD_T_RCD, ARD_T_RPPB, ARD_T_RPAB, ARD_T_RAS, ARD_T_RC, ARD_T_RRDL, ARD_T_RRDS,
                       ARD_T_FAW, ARD_T_CCDMW, ARD_T_RTW, ARD_T_RFCAB, ARD_T_RFCPB, ARD_T_PBR2PBR,
                       ARD_T_XP, ARD_T_XSR, ARD_T_SR, ARD_T_MRW, ARD_T_MRD, ARD_T_CCDL, ARD_T_CCDS};
    int spans[$];
    int longest = 0;
    int close;
    foreach (fields[i]) spans.push_back(set0_field(fields[i]));
    spans.push_back(set0_field(ARD_T_WDLAT) + b + set0_field(ARD_T_WTRL));
    spans.push_back(set0_field(ARD_T_WDLAT) + b + set0_field(ARD_T_WTRS));
    spans.push_back(b + set0_field(ARD_T_RKRD));
    spans.push_back(b + set0_field(ARD_T_RKWR));
    spans.push_back(b + set0_field(ARD_T_RTP));
    spans.push_back(set0_field(ARD_T_WDLAT) + b + set0_field(ARD_T_WR));
    close = set0_field(ARD_T_RAS);
    if (b + set0_field(ARD_T_RTP) > close) close = b + set0_field(ARD_T_RTP);
    if (set0_field(ARD_T_WDLAT) + b + set0_field(ARD_T_WR) > close)
      close = set0_field(ARD_T_WDLAT) + b + set0_field(ARD_T_WR);
    spans.push_back(close + set0_field(ARD_T_RPPB));
    foreach (spans[i]) if (spans[i] > longest) longest = spans[i];
    return longest;
  endfunction

  // Commands at the pins against the rise of phy_init_start: in a repeated initialization every
  // command from the rise on must be at least the longest distance of set 0 after every command
  // before it. A command is at the pins in the cycle after it leaves the sequencer or the refresh
  // model, and phy_init_start is at the pins in its own cycle.
  bit sc_again = 1'b0;
  bit sc_start_q = 1'b0;
  bit sc_pending = 1'b0;
  int sc_rise = -1;
  int sc_before = -100000;
  int sc_pins[$];
  int sc_guard = 0;
  int sc_checked = 0;
  int sc_nearest = -1;

  task automatic sc_judge(input int pin);
    int gap = pin - sc_before;
    sc_pending = 1'b0;
    sc_checked++;
    if (sc_nearest < 0 || gap < sc_nearest) sc_nearest = gap;
    check(gap >= sc_guard, $sformatf(
          "command at the pins in cycle %0d, %0d cycles after phy_init_start rose and %0d after the last command before it, set 0 asks for %0d",
          pin, pin - sc_rise, gap, sc_guard));
  endtask

  // Record a command; the rise may be seen in the same step after it
  task automatic sc_command(input int pin);
    sc_pins.push_back(pin);
    if (sc_pins.size() > 8) void'(sc_pins.pop_front());
    if (sc_pending && pin >= sc_rise) sc_judge(pin);
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      sc_again   = 1'b0;
      sc_start_q = 1'b0;
      sc_pending = 1'b0;
      sc_rise    = -1;
      sc_pins.delete();
    end else begin
      if (seq_cmd_valid) sc_command(cyc + 1);
      if (phy_init_start && !sc_start_q && sc_again) begin
        int first_after = -1;
        sc_rise = cyc;
        sc_guard = set0_longest();
        sc_before = -100000;
        foreach (sc_pins[i]) begin
          if (sc_pins[i] < sc_rise && sc_pins[i] > sc_before) sc_before = sc_pins[i];
          if (sc_pins[i] >= sc_rise && (first_after < 0 || sc_pins[i] < first_after))
            first_after = sc_pins[i];
        end
        sc_pending = 1'b1;
        if (first_after >= 0) sc_judge(first_after);
      end
      sc_start_q = phy_init_start;
      if (seq_init_done) sc_again = 1'b1;
    end
  end

  // Slots given back while the PHY has not yet answered
  bit free_in_phy = 1'b0;
  always @(posedge clk) begin
    if (rst_n && phy_init_start && !phy_init_done && !seq_own) free_in_phy = 1'b1;
  end

  // Expected command stream
  typedef struct {
    logic [3:0] code;
    logic rank;
    logic [7:0] ma;
    logic [7:0] op;
    int gap;
  } cmd_t;
  cmd_t want[$];
  int last_cmd_cyc;
  int last_gap;
  logic [3:0] last_code;
  int cmds_seen;
  int done_pulses;
  int mrr_pending;
  logic [7:0] last_mrr;
  bit last_mrr_ok;
  int mrr_returned_cyc;

  function automatic logic [7:0] mrr_reply(input logic rank, input logic [7:0] ma);
    return ma ^ {7'd0, rank} ^ 8'h5a;
  endfunction

  // Build the table and the stream it must produce, optionally with rank 0 in the first entry
  bit first_rank0 = 1'b0;
  task automatic build_table(input int count, input bit two_ranks);
    int used;
    used = (count > 32) ? 32 : count;
    want.delete();
    for (int i = 0; i < 32; i++) begin
      logic [1:0] mask;
      bit is_mrr;
      logic [7:0] ma;
      logic [7:0] op;
      logic [7:0] wait_cycles;
      mask = 2'(rnd());
      if (i == 0 && first_rank0) mask[0] = 1'b1;
      is_mrr = (rnd() % 4) == 0;
      ma = 8'(rnd());
      op = 8'(rnd());
      wait_cycles = ((rnd() % 3) == 0) ? 8'(rnd() % 40) : 8'd0;
      table_mem[i] = '0;
      table_mem[i][ARD_MRW_RANK_LSB+:2] = mask;
      table_mem[i][ARD_MRW_IS_MRR] = is_mrr;
      table_mem[i][ARD_MRW_MA_LSB+:8] = ma;
      table_mem[i][ARD_MRW_OP_LSB+:8] = op;
      table_mem[i][ARD_MRW_WAIT_LSB+:8] = wait_cycles;
      table_mem[i][7:3] = 5'(rnd());
      if (i < used) begin
        for (int r = 0; r < 2; r++) begin
          if (mask[r] && (r == 0 || two_ranks)) begin
            cmd_t c;
            c.code = is_mrr ? ARD_CMD_MRR : ARD_CMD_MRW;
            c.rank = 1'(r);
            c.ma   = ma;
            c.op   = is_mrr ? 8'd0 : op;
            c.gap  = (int'(wait_cycles) > set0_mrd) ? int'(wait_cycles) : set0_mrd;
            want.push_back(c);
          end
        end
      end
    end
    csr_mrw_count = 6'(count);
    csr_two_ranks = two_ranks;
  endtask

  // Frequency switch model: quiet bank timers, owed refreshes and the PHY acknowledge
  always @(negedge clk) begin
    if (!rst_n) begin
      fq_quiet_hold = 0;
      phy_freq_ack  = 1'b0;
    end else begin
      if (fq_quiet_hold > 0) fq_quiet_hold--;
      bnk_quiet = (fq_quiet_hold == 0);
      if (phy_freq_req && !fq_no_ack) begin
        if (fq_ack_delay > 0) begin
          fq_ack_delay--;
        end else if (!phy_freq_ack) begin
          phy_freq_ack = 1'b1;
          phy_set = phy_freq_set;
        end
      end else if (!phy_freq_req) begin
        phy_freq_ack = 1'b0;
      end
    end
  end

  // Check the switch commands and handshake
  always @(posedge clk) begin
    if (rst_n) begin
      if (seq_cmd_valid && seq_freq_busy) begin
        fq_seen = {fq_seen, $sformatf(" %0d/%0d", seq_cmd_code, seq_cmd_rank)};
        check(!phy_freq_req, "no command during the handshake");
        check(seq_ref_hold, "refresh held while the sequencer issues");
        check(bnk_quiet || seq_cmd_rank[0], "first command of a step waits for quiet bank timers");
        if (seq_cmd_code == ARD_CMD_SRE) fq_sre_cyc = cyc;
        if (seq_cmd_code == ARD_CMD_SRX) begin
          check(cyc - fq_load_cyc >= fq_new_sr, "SR of the new set before SRX");
          fq_srx_cyc = cyc;
        end
        fq_quiet_hold = 3 + int'(rnd() % 6);
      end
      if (phy_freq_req) begin
        check(seq_freq_busy && seq_own, "request only inside a switch");
        check(cyc > fq_sre_cyc, "request after the last SRE has left the slot register");
        check(phy_freq_set == fq_target, "target set on phy_freq_set");
        if (fq_req_cyc < 0) fq_req_cyc = cyc;
      end else if (fq_req_cyc >= 0 && fq_fall_cyc < 0) begin
        fq_fall_cyc = cyc;
      end
      if (phy_freq_ack && phy_freq_req && fq_ack_cyc < 0) fq_ack_cyc = cyc;
      if (phy_freq_ack && phy_freq_req) fq_acked = 1'b1;
      if (seq_tim_load && seq_freq_busy) fq_load_cyc = cyc;
      if (seq_ref_restart) fq_restarts++;
      if (seq_freq_done) fq_done++;
      if (seq_freq_err) begin
        fq_errs++;
        fq_last_cause = seq_freq_cause;
      end
      check(!(seq_running && seq_freq_busy), "running and switching exclusive");
    end
  end

  // Check each command against the stream and its spacing
  always @(posedge clk) begin
    if (rst_n) begin
      check(!(seq_running && seq_init_busy), "running and busy exclusive");
      if (seq_cmd_valid && !seq_freq_busy) begin
        cmds_seen++;
        check(seq_own, "command only while owning the slot");
        check(loaded, "command after the timing set load");
        check(mrr_pending == 0, "command after the previous MRR value");
        check(cyc - fq_srx_cyc >= set0_xsr, $sformatf(
              "table command %0d cycles after a switch's SRX, XSR of set 0 %0d", cyc - fq_srx_cyc,
              set0_xsr));
        if (want.size() == 0) begin
          check(1'b0, "command beyond the table");
        end else begin
          check(
              seq_cmd_code == want[0].code && seq_cmd_rank[0] == want[0].rank &&
                    seq_cmd_ma == want[0].ma && seq_cmd_op == want[0].op,
              $sformatf(
              "command %0d rank %0d ma %h op %h want %0d rank %0d ma %h op %h",
              seq_cmd_code,
              seq_cmd_rank,
              seq_cmd_ma,
              seq_cmd_op,
              want[0].code,
              want[0].rank,
              want[0].ma,
              want[0].op
              ));
          if (last_cmd_cyc >= 0) begin
            check(cyc - last_cmd_cyc >= last_gap, $sformatf(
                  "gap %0d want at least %0d", cyc - last_cmd_cyc, last_gap));
            if (last_code == ARD_CMD_MRW && seq_cmd_code == ARD_CMD_MRW) begin
              check(cyc - last_cmd_cyc >= set0_mrw, "tMRW between mode-register writes");
            end
          end
          last_cmd_cyc = cyc;
          last_gap = want[0].gap;
          last_code = seq_cmd_code;
          if (seq_cmd_code == ARD_CMD_MRR) begin
            mrr_pending = 1;
            mrr_value = mrr_reply(seq_cmd_rank[0], seq_cmd_ma);
            mrr_due = 4 + int'(rnd() % 30);
          end
          void'(want.pop_front());
        end
      end
      if (phy_mrr_valid) begin
        mrr_pending = 0;
        last_mrr = phy_mrr_data;
        last_mrr_ok = 1;
        mrr_returned_cyc = cyc;
      end
      if (seq_init_done) begin
        done_pulses++;
        check(want.size() == 0, "every table command issued before done");
        check(mrr_pending == 0, "MRR value returned before done");
        if (last_cmd_cyc >= 0) begin
          check(cyc - last_cmd_cyc >= last_gap, "last entry's wait before done");
        end
      end
    end
  end

  // Refresh model: the owed count rises once per interval, a request reaches the bank unit two
  // cycles after it is made, and the bank unit places the refresh only while the sequencer leaves
  // the slots. Refresh held by the sequencer is neither requested nor counted as owed. A request
  // that still waits for the last refresh's RFCAB is not yet in the command pipeline, so it leaves
  // the bank unit idle. A new interval takes the length of the set active in the cycle in which
  // the last one ends, and the end of an interval is flagged from the cycle before to two cycles
  // ahead.
  bit rm_on = 1'b0;
  bit rm_pull;
  int rm_interval;
  int rm_limit;
  int rm_credit;
  int rm_phase;
  int rm_refs;
  int rm_max_owed;
  int rm_last_ref = -100000;
  int rm_last_rfc = 0;
  int rm_table_cyc = -100000;
  bit rm_req_d1;
  bit rm_req_d2;
  always @(posedge clk) begin
    if (!rst_n || !rm_on) begin
      rm_req_d1 = 1'b0;
      rm_req_d2 = 1'b0;
      rm_owed  <= 1'b0;
      rm_near  <= 1'b0;
      rm_quiet <= 1'b1;
      rm_idle  <= 1'b1;
    end else begin
      bit fire;
      bit request;
      bit tick;

      // Table commands keep RFCAB of set 0 after a refresh
      if (seq_cmd_valid && !seq_freq_busy) begin
        check(cyc - rm_last_ref >= set0_rfcab, $sformatf(
              "table command %0d cycles after a refresh, RFCAB %0d", cyc - rm_last_ref, set0_rfcab));
        rm_table_cyc = cyc;
      end

      // Place a requested refresh when the slots are free and the last one has ended. Its timer
      // runs with RFCAB of the set active at the time.
      fire = rm_req_d2 && !seq_own && (cyc - rm_last_ref >= rm_last_rfc);
      if (fire) begin
        sc_command(cyc + 1);
        check(cyc - rm_table_cyc >= set0_mrd, "refresh MRD after a table command");
        rm_last_ref = cyc;
        rm_last_rfc = rm_cur_rfc;
        rm_credit--;
        rm_refs++;
      end

      // Count intervals and check the owed count at each
      rm_phase++;
      tick = rm_phase >= rm_interval;
      if (tick) begin
        rm_phase = 0;
        rm_interval = rm_next_interval;
        rm_credit++;
        check(rm_credit <= ((rm_limit == 0) ? 1 : rm_limit), $sformatf(
              "owed count %0d past REF.LIMIT %0d", rm_credit, rm_limit));
      end
      if (rm_credit > rm_max_owed) rm_max_owed = rm_credit;

      request = !seq_ref_hold && ((rm_credit > 0) || (rm_pull && (rm_credit > -rm_limit)));
      rm_req_d2 = rm_req_d1;
      rm_req_d1 = request;
      rm_owed  <= !seq_ref_hold && (rm_credit > 0);
      rm_near  <= tick || (rm_interval - rm_phase <= 3);
      rm_quiet <= (cyc + 1 - rm_last_ref >= rm_last_rfc) && !fire;
      rm_idle  <= !((rm_req_d1 || rm_req_d2) && (cyc + 2 - rm_last_ref >= rm_last_rfc));
    end
  end

  // Start the refresh model, with RFCAB of the set now active
  task automatic refresh_on(input int interval, input int limit, input int rfc, input bit pull);
    rm_interval = interval;
    rm_next_interval = interval;
    rm_limit = limit;
    rm_cur_rfc = rfc;
    rm_pull = pull;
    rm_credit = 0;
    rm_phase = 0;
    rm_max_owed = 0;
    rm_last_ref = -100000;
    rm_last_rfc = 0;
    rm_table_cyc = -100000;
    @(negedge clk);
    rm_on = 1'b1;
  endtask

  task automatic refresh_off();
    @(negedge clk);
    rm_on = 1'b0;
    repeat (2) @(posedge clk);
  endtask

  // Wait for done and check the final state
  task automatic init_and_check(input string name, input int count, input bit two_ranks);
    int guard;
    int pulses_before;
    build_table(count, two_ranks);
    loaded = 0;
    last_cmd_cyc = -1;
    last_mrr_ok = 0;
    pulses_before = done_pulses;
    @(negedge clk);
    csr_init_start = 1'b1;
    @(negedge clk);
    csr_init_start = 1'b0;
    guard = 0;
    while (done_pulses == pulses_before && guard < 20000) begin
      @(posedge clk);
      if (guard == 3)
        check(!seq_running && seq_init_busy, "busy and stopped during initialization");
      guard++;
    end
    @(posedge clk);
    check(seq_running == !csr_quiesce_req && !seq_init_busy && !seq_own, $sformatf(
          "%s: running after init", name));
    check(done_pulses == pulses_before + 1, $sformatf("%s: one done pulse", name));
    check(want.size() == 0, $sformatf("%s: table walked", name));
    if (last_mrr_ok) begin
      check(seq_mrr_valid && seq_mrr_data == last_mrr, $sformatf("%s: MRR value captured", name));
    end else begin
      check(!seq_mrr_valid, $sformatf("%s: no MRR value", name));
    end
    $display("tb_seq: %s: %0d commands, %0d passed, %0d failed", name, cmds_seen, passed, failed);
  endtask

  // Quiesce with traffic that drains after a while
  task automatic quiesce_and_check(input int drain_cycles);
    @(negedge clk);
    txq_rq_empty = 1'b0;
    bnk_idle = 1'b0;
    csr_quiesce_req = 1'b1;
    @(posedge clk);
    @(posedge clk);
    check(!seq_running, "running drops on quiesce");
    repeat (drain_cycles) begin
      @(posedge clk);
      check(!seq_quiesced, "not quiesced while traffic remains");
    end
    @(negedge clk);
    txq_rq_empty = 1'b1;
    @(posedge clk);
    check(!seq_quiesced, "not quiesced while banks are busy");
    @(negedge clk);
    bnk_idle = 1'b1;
    repeat (3) @(posedge clk);
    check(seq_quiesced && !seq_running, "quiesced once drained");
    @(negedge clk);
    csr_quiesce_req = 1'b0;
    repeat (2) @(posedge clk);
    check(!seq_quiesced && seq_running, "running again after release");
    $display("tb_seq: quiesce: %0d passed, %0d failed", passed, failed);
  endtask

  // Arm the PHY model and the handshake record for one switch
  task automatic fq_arm(input logic [1:0] target, input int new_sr, input int ack_delay, input bit no_ack);
    fq_target = target;
    fq_new_sr = new_sr;
    fq_ack_delay = ack_delay;
    fq_acked = 1'b0;
    fq_no_ack = no_ack;
    fq_req_cyc = -1;
    fq_fall_cyc = -1;
    fq_ack_cyc = -1;
    fq_load_cyc = 0;
    fq_sre_cyc = 0;
    fq_seen = "";
  endtask

  // Request a switch and return when the controller runs again
  task automatic freq_and_check(input string name, input logic [1:0] target, input bit two_ranks,
                                input bit no_ack);
    int guard;
    int errs_before;
    int done_before;
    int restarts_before;
    string want_seen;
    fq_arm(target, 2 + int'(rnd() % 12), 2 + int'(rnd() % 20), no_ack);
    errs_before = fq_errs;
    done_before = fq_done;
    restarts_before = fq_restarts;
    csr_freq_timeout = no_ack ? 16'd40 : 16'd0;

    // Start with queued traffic and an owed refresh
    @(negedge clk);
    txq_rq_empty = 1'b0;
    ref_owed = 1'b1;
    csr_freq_target = target;
    csr_freq_start = 1'b1;
    @(negedge clk);
    csr_freq_start = 1'b0;
    @(posedge clk);
    check(!seq_running && seq_freq_busy, {name, ": running drops, busy rises"});
    repeat (15) @(posedge clk);
    check(!seq_own && !seq_ref_hold, {name, ": slots and refresh kept while traffic drains"});

    // A second request during the switch is refused
    @(negedge clk);
    csr_freq_start = 1'b1;
    @(negedge clk);
    csr_freq_start = 1'b0;
    repeat (2) @(posedge clk);
    check(fq_errs == errs_before + 1 && fq_last_cause == ARD_FREQ_CAUSE_BUSY,
          {name, ": request during a switch refused"});
    @(negedge clk);
    txq_rq_empty = 1'b1;
    repeat (15) @(posedge clk);
    check(!seq_own && !seq_ref_hold, {name, ": slots kept while a refresh is owed"});
    @(negedge clk);
    ref_owed = 1'b0;

    guard = 0;
    while (!seq_running && guard < 2000) begin
      @(posedge clk);
      guard++;
    end
    check(seq_running && !seq_freq_busy && !seq_own && !seq_ref_hold, {name, ": running again"});
    repeat (2) @(posedge clk);
    want_seen = two_ranks ? " 6/0 6/1 11/0 11/1 12/0 12/1" : " 6/0 11/0 12/0";
    check(fq_seen == want_seen, $sformatf("%s: commands%s, want%s", name, fq_seen, want_seen));
    check(fq_req_cyc >= 0, {name, ": handshake ran"});
    check(fq_restarts == restarts_before + 1, {name, ": refresh restarted once"});
    if (no_ack) begin
      check(fq_loads == 0, {name, ": no load without an acknowledge"});
      check(fq_errs == errs_before + 2 && fq_last_cause == ARD_FREQ_CAUSE_TIMEOUT,
            {name, ": time-out reported"});
      check(fq_done == done_before, {name, ": no done after a time-out"});
    end else begin
      check(fq_acked && fq_done == done_before + 1, {name, ": load and done"});
      check(fq_errs == errs_before + 1, {name, ": no further error"});
    end
    $display("tb_seq: %s: %0d passed, %0d failed", name, passed, failed);
  endtask

  // Release a quiesce and check that traffic is admitted again
  task automatic release_quiesce(input string name);
    @(negedge clk);
    csr_quiesce_req = 1'b0;
    repeat (3) @(posedge clk);
    check(seq_running, {name, ": running after release"});
  endtask

  // Run initialization again a few cycles after a refresh, while quiesced or while running
  task automatic reinit_after_refresh(input string name, input bit quiesced);
    int guard;
    int refs_before;
    refresh_on(250, 2, 30, 1'b0);
    if (quiesced) begin
      @(negedge clk);
      csr_quiesce_req = 1'b1;
    end
    refs_before = rm_refs;
    guard = 0;
    while (rm_refs == refs_before && guard < 2000) begin
      @(posedge clk);
      guard++;
    end
    check(rm_refs > refs_before && seq_quiesced == quiesced, {name, ": refresh placed first"});
    repeat (2 + int'(rnd() % 8)) @(posedge clk);
    first_rank0 = 1'b1;
    init_and_check(name, 8, 1'b1);
    first_rank0 = 1'b0;
    if (quiesced) release_quiesce(name);
    refresh_off();
  endtask

  // Walk a long table while intervals keep ending
  task automatic table_with_refresh(input string name, input int count, input bit two_ranks,
                                    input int interval, input int limit, input int rfc);
    int refs_before;
    set0_mrw = 10;
    set0_mrd = 30;
    refresh_on(interval, limit, rfc, 1'b1);
    repeat (interval / 2) @(posedge clk);
    refs_before = rm_refs;
    init_and_check(name, count, two_ranks);
    check(rm_refs >= refs_before + 3, $sformatf("%s: %0d refreshes during the table", name,
                                                 rm_refs - refs_before));
    $display("tb_seq: %s: %0d refreshes, owed count at most %0d", name, rm_refs - refs_before,
             rm_max_owed);
    refresh_off();
  endtask

  // Initialize again after a switch to a set with a shorter RFCAB and XSR, a few cycles after a
  // refresh, with refreshes owed and a PHY that answers at once. The longest distance of set 0
  // comes from another timing rule in each round.
  task automatic reinit_after_switch(input int round);
    string name;
    string rule;
    int refs_before;
    int checked_before;
    bit quiesced;
    quiesced = round[0];
    foreach (set0_extra[f]) set0_extra[f] = 0;
    case (round)
      0: rule = "XSR";
      1: begin
        set0_extra[ARD_T_RC] = set0_xsr + 30 + int'(rnd() % 40);
        rule = "RC";
      end
      2: begin
        set0_extra[ARD_T_WDLAT] = 10 + int'(rnd() % 10);
        set0_extra[ARD_T_WR] = 60 + int'(rnd() % 30);
        set0_extra[ARD_T_RAS] = 30;
        set0_extra[ARD_T_RPPB] = 20 + int'(rnd() % 20);
        rule = "write auto-precharge";
      end
      3: begin
        set0_extra[ARD_T_PBR2PBR] = set0_xsr + 20 + int'(rnd() % 20);
        rule = "PBR2PBR";
      end
      4: begin
        set0_extra[ARD_T_FAW] = set0_xsr + 20 + int'(rnd() % 20);
        set0_extra[ARD_T_RFCPB] = set0_xsr + 10;
        rule = "FAW";
      end
      5: begin
        set0_extra[ARD_T_WDLAT] = 20;
        set0_extra[ARD_T_WTRL] = set0_xsr + int'(rnd() % 20);
        rule = "WTRL";
      end
      6: begin
        set0_extra[ARD_T_RAS] = set0_xsr + 10 + int'(rnd() % 20);
        set0_extra[ARD_T_RPPB] = 15;
        rule = "RAS auto-precharge";
      end
      default: begin
        set0_extra[ARD_T_SR] = set0_xsr + 25;
        rule = "SR";
      end
    endcase
    name = {"re-init after a switch, ", rule};
    if (quiesced) name = {name, ", quiesced"};
    else name = {name, ", running"};
    if (round[2]) name = {name, ", slow PHY"};

    // Switch to a set whose refresh is shorter
    fq_rfcab = 16 + int'(rnd() % 12);
    fq_xsr = fq_rfcab + 6;
    freq_and_check({name, ": switch"}, 2'd1, csr_two_ranks, 1'b0);
    fq_rfcab = 0;

    // Owe three refreshes, which go out at the short RFCAB, and start a few cycles after one
    refresh_on(500, 4, rm_cur_rfc, round[1]);
    rm_credit = 3;
    if (round[2]) begin
      phy_slow = 150;
    end else begin
      phy_done_hold = 1'b1;
      phy_init_done = 1'b1;
    end
    free_in_phy = 1'b0;
    if (quiesced) begin
      @(negedge clk);
      csr_quiesce_req = 1'b1;
    end
    refs_before = rm_refs;
    while (rm_refs < refs_before + 2) @(posedge clk);
    repeat (1 + int'(rnd() % 6)) @(posedge clk);
    checked_before = sc_checked;
    sc_nearest = -1;
    first_rank0 = 1'b1;
    init_and_check(name, 6, 1'b1);
    first_rank0 = 1'b0;
    check(sc_checked == checked_before + 1, {name, ": a command after the start was checked"});
    if (round[2]) check(free_in_phy, {name, ": slots given to refresh before the PHY answered"});
    $display("tb_seq: %s: nearest command across the start %0d cycles apart, set 0 asks for %0d, owed count at most %0d",
             name, sc_nearest, sc_guard, rm_max_owed);
    if (quiesced) release_quiesce(name);
    refresh_off();
    phy_done_hold = 1'b0;
    phy_slow = 0;
    foreach (set0_extra[f]) set0_extra[f] = 0;
  endtask

  // Initialization written while an insert granted in the same cycle is still to land
  task automatic init_with_late_insert();
    int landed = -1;
    int released = -1;
    int rise = -1;
    fork
      init_and_check("init with a late insert", 2, 1'b0);
      begin
        @(posedge csr_init_start);
        repeat (2) @(negedge clk);
        txq_rq_empty = 1'b0;
        landed = cyc;
        repeat (12) @(negedge clk);
        txq_rq_empty = 1'b1;
        released = cyc;
      end
      begin
        @(posedge phy_init_start);
        rise = cyc;
      end
    join
    check(landed >= 0 && rise > released, $sformatf(
          "init with a late insert: insert from cycle %0d to %0d, phy_init_start in cycle %0d",
          landed, released, rise));
  endtask

  // Initialize again on a set whose refresh interval is shorter than the guard, with the drain
  // released around an interval end. An interval that started on that set must not end a second
  // time in the guard, so the owed count stays within the limit.
  task automatic reinit_short_interval(input int offset);
    string name;
    int interval;
    name = $sformatf("re-init on a short interval, offset %0d", offset);
    foreach (set0_extra[f]) set0_extra[f] = 0;
    interval = 40 + int'(rnd() % 20);
    fq_rfcab = 16;
    fq_xsr = 22;
    fq_interval = interval;
    freq_and_check({name, ": switch"}, 2'd1, csr_two_ranks, 1'b0);
    fq_rfcab = 0;
    fq_interval = 0;
    set0_interval = 600;
    refresh_on(interval, offset % 2, 16, 1'b0);
    repeat (interval + int'(rnd() % 7)) @(posedge clk);
    @(negedge clk);
    while (rm_interval - rm_phase != offset + 2) @(negedge clk);
    init_and_check(name, 2, 1'b0);
    check(rm_max_owed <= 1, $sformatf("%s: owed count at most %0d", name, rm_max_owed));
    refresh_off();
    set0_interval = 0;
  endtask

  // Acknowledge offset cycles from the end of the time-out, counted at the pins
  task automatic freq_edge(input int timeout, input int offset);
    int guard;
    int errs_before;
    int done_before;
    int ack_at;
    logic [1:0] set_before;
    logic [1:0] target;
    string name;
    set_before = ctrl_set;
    target = 2'((int'(ctrl_set) + 1 + int'(rnd() % 2)) % 3);
    ack_at = timeout + offset;
    name = $sformatf("acknowledge %0d cycles after the request, time-out %0d", ack_at, timeout);
    fq_arm(target, 2 + int'(rnd() % 6), ack_at, 1'b0);
    phy_set = ctrl_set;
    errs_before = fq_errs;
    done_before = fq_done;
    csr_freq_timeout = 16'(timeout);
    @(negedge clk);
    csr_freq_target = target;
    csr_freq_start = 1'b1;
    @(negedge clk);
    csr_freq_start = 1'b0;
    guard = 0;
    while (!(seq_running && !seq_freq_busy) && guard < 2000) begin
      @(posedge clk);
      guard++;
    end
    repeat (2) @(posedge clk);
    check(seq_running && fq_req_cyc >= 0 && fq_fall_cyc > fq_req_cyc, {name, ": handshake ran"});
    if (ack_at <= timeout) begin
      check(fq_ack_cyc == fq_req_cyc + ack_at, {name, ": acknowledge while the request stands"});
      check(fq_fall_cyc == ((ack_at + 3 < timeout + 1) ? fq_req_cyc + ack_at + 3 :
                                                      fq_req_cyc + timeout + 1), $sformatf(
            "%s: request fell %0d cycles after it rose", name, fq_fall_cyc - fq_req_cyc));
      check(fq_done == done_before + 1 && fq_errs == errs_before && ctrl_set == target, $sformatf(
            "%s: switch completes (done %0d, errors %0d, set %0d)", name, fq_done - done_before,
            fq_errs - errs_before, ctrl_set));
    end else begin
      check(fq_ack_cyc < 0, {name, ": no acknowledge after the fall"});
      check(fq_fall_cyc == fq_req_cyc + timeout + 1, $sformatf(
            "%s: request fell %0d cycles after it rose", name, fq_fall_cyc - fq_req_cyc));
      check(fq_errs == errs_before + 1 && fq_last_cause == ARD_FREQ_CAUSE_TIMEOUT &&
                fq_done == done_before && ctrl_set == set_before, {name, ": time-out reported"});
    end
    check(phy_set == ctrl_set, $sformatf("%s: PHY on set %0d, controller on set %0d", name,
                                         phy_set, ctrl_set));
    $display("tb_seq: %s: %0d passed, %0d failed", name, passed, failed);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rnd_state = seed * 32'h9e37_79b9 + 32'h7f4a_7c15;
    $display("tb_seq: seed %0d", seed);
    csr_init_start = 1'b0;
    csr_quiesce_req = 1'b0;
    csr_mrw_count = '0;
    csr_two_ranks = 1'b1;
    txq_rq_empty = 1'b1;
    txq_wq_empty = 1'b1;
    bnk_idle = 1'b1;
    phy_init_done = 1'b0;
    phy_mrr_data = '0;
    mrr_due = 0;
    mrr_pending = 0;
    set0_mrw = 6;
    set0_mrd = 9;

    // Short gaps before the load catch use of a stale active set
    csr_tim_act = '0;
    csr_tim_act[ARD_T_MRW*ARD_TIM_W+:ARD_TIM_W] = 16'd1;
    csr_tim_act[ARD_T_MRD*ARD_TIM_W+:ARD_TIM_W] = 16'd1;
    for (int i = 0; i < 32; i++) table_mem[i] = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(posedge clk);
    check(!seq_running && !phy_init_start && !seq_own, "idle after reset");

    // Initialization with an empty table, then full tables
    init_and_check("empty table", 0, 1'b1);
    quiesce_and_check(10);

    // Second initialization drains traffic first
    @(negedge clk);
    txq_wq_empty = 1'b0;
    set0_mrw = 4;
    set0_mrd = 12;
    fork
      init_and_check("two ranks, 12 entries", 12, 1'b1);
      begin
        repeat (20) @(posedge clk);
        check(!phy_init_start, "init waits for the drain");
        @(negedge clk);
        txq_wq_empty = 1'b1;
      end
    join
    init_and_check("one rank, 20 entries", 20, 1'b0);
    quiesce_and_check(30);
    set0_mrw = 14;
    set0_mrd = 5;
    init_and_check("full table clamps at 32", 45, 1'b1);

    // Re-initialization requested during a quiesce
    @(negedge clk);
    csr_quiesce_req = 1'b1;
    repeat (5) @(posedge clk);
    check(seq_quiesced, "quiesced before re-init");
    init_and_check("re-init while quiesced", 8, 1'b1);
    repeat (3) @(posedge clk);
    check(!seq_running && seq_quiesced, "quiesce request still honoured after re-init");
    @(negedge clk);
    csr_quiesce_req = 1'b0;
    repeat (3) @(posedge clk);
    check(seq_running, "running after release");

    // Reset in mid-sequence returns to idle
    build_table(16, 1'b1);
    @(negedge clk);
    csr_init_start = 1'b1;
    @(negedge clk);
    csr_init_start = 1'b0;
    repeat (60) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    fq_srx_cyc = -100000;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);
    check(!seq_running && !seq_own && !seq_init_busy && !phy_init_start, "reset in mid-sequence");
    mrr_pending = 0;
    mrr_due = 0;
    init_and_check("init after reset", 10, 1'b1);

    // Frequency switches on two ranks and one, then a PHY that never answers
    fq_loads = 0;
    freq_and_check("switch to set 1", 2'd1, 1'b1, 1'b0);
    freq_and_check("switch to set 2", 2'd2, 1'b1, 1'b0);
    init_and_check("one rank", 4, 1'b0);
    freq_and_check("switch to set 0, one rank", 2'd0, 1'b0, 1'b0);
    fq_loads = 0;
    freq_and_check("PHY time-out", 2'd1, 1'b0, 1'b1);

    // Invalid set, and a request while quiesced
    begin
      int errs_before;
      errs_before = fq_errs;
      @(negedge clk);
      csr_freq_target = 2'd3;
      csr_freq_start = 1'b1;
      @(negedge clk);
      csr_freq_start = 1'b0;
      repeat (3) @(posedge clk);
      check(fq_errs == errs_before + 1 && fq_last_cause == ARD_FREQ_CAUSE_SET && seq_running &&
            !seq_freq_busy, "invalid set refused, still running");
      quiesce_and_check(5);
      @(negedge clk);
      csr_quiesce_req = 1'b1;
      repeat (3) @(posedge clk);
      @(negedge clk);
      csr_freq_target = 2'd1;
      csr_freq_start = 1'b1;
      @(negedge clk);
      csr_freq_start = 1'b0;
      repeat (3) @(posedge clk);
      check(fq_errs == errs_before + 2 && fq_last_cause == ARD_FREQ_CAUSE_BUSY && !seq_freq_busy,
            "request while quiesced refused");
      @(negedge clk);
      csr_quiesce_req = 1'b0;
      repeat (3) @(posedge clk);
    end

    // Reset in the middle of a switch
    @(negedge clk);
    fq_target = 2'd2;
    csr_freq_target = 2'd2;
    csr_freq_start = 1'b1;
    @(negedge clk);
    csr_freq_start = 1'b0;
    fq_no_ack = 1'b1;
    csr_freq_timeout = 16'd0;
    repeat (40) @(posedge clk);
    check(phy_freq_req, "handshake waiting before the reset");
    @(negedge clk);
    rst_n = 1'b0;
    fq_srx_cyc = -100000;
    #1;
    check(!phy_freq_req, "request low on the reset level");
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    fq_no_ack = 1'b0;
    repeat (3) @(posedge clk);
    check(!seq_running && !seq_own && !seq_freq_busy && !seq_ref_hold, "reset in mid-switch");
    init_and_check("init after a reset in mid-switch", 6, 1'b1);

    // Repeated initialization against refresh: RFCAB of a refresh just placed, and the owed count
    // through long tables
    reinit_after_refresh("re-init after a refresh, quiesced", 1'b1);
    reinit_after_refresh("re-init after a refresh, running", 1'b0);
    table_with_refresh("long table, two ranks, limit 1", 32, 1'b1, 150, 1, 20);
    table_with_refresh("long table, one rank, limit 0", 32, 1'b0, 120, 0, 30);

    // Repeated initialization after a switch: set 0 from phy_init_start on
    for (int round = 0; round < 8; round++) reinit_after_switch(round);
    for (int offset = 0; offset < 10; offset++) reinit_short_interval(offset);
    init_with_late_insert();

    // Acknowledges around the end of the time-out
    for (int offset = -3; offset <= 2; offset++) begin
      freq_edge(10 + int'(rnd() % 20), offset);
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_seq failed");
    $finish;
  end

  initial begin
    #2000000;
    $fatal(1, "tb_seq: timeout");
  end

  // Stop a run that no longer makes progress: the cycle watchdog fails the test
  int unsigned wd_cycles = 0;
  int unsigned wd_limit = 40000;
  initial begin
    if ($value$plusargs("max_cycles=%d", wd_limit)) $display("tb_seq: cycle watchdog at %0d cycles", wd_limit);
  end
  always @(posedge clk) begin
    wd_cycles <= wd_cycles + 1;
    if (wd_cycles == wd_limit) begin
      $display("0 passed, 1 failed");
      $fatal(1, "tb_seq: cycle watchdog expired after %0d cycles", wd_limit);
    end
  end
  final $display("tb_seq: %0d cycles", wd_cycles);

endmodule
