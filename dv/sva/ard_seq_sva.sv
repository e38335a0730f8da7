// Sequencer checker

module ard_seq_sva (
    input        clk,
    input        rst_n,
    input        csr_two_ranks,
    input [15:0] csr_freq_timeout,
    input        phy_init_done,
    input        phy_init_start,
    input        phy_freq_req,
    input        phy_freq_ack,
    input        seq_freq_busy,
    input        seq_freq_done,
    input        seq_freq_err,
    input [ 1:0] seq_freq_cause,
    input [ 1:0] seq_freq_set,
    input [ 1:0] seq_tim_sel,
    input [511:0] csr_tim_act,
    input        seq_ref_hold,
    input        ref_owed,
    input        seq_running,
    input        seq_init_busy,
    input        seq_quiesced,
    input        seq_init_done,
    input        seq_tim_load,
    input        seq_own,
    input        seq_cmd_valid,
    input [ 3:0] seq_cmd_code,
    input [ 0:0] seq_cmd_rank
);

  `include "ard_defs.vh"
  `include "ard_regs.vh"

  // Level handshake with the PHY
  a_init_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    phy_init_start && !phy_init_done |=> phy_init_start);

  a_init_busy :
  assert property (@(posedge clk) disable iff (!rst_n) phy_init_start |-> seq_init_busy);

  // Pulses last one cycle
  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) seq_init_done |=> !seq_init_done);

  a_load_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) seq_tim_load |=> !seq_tim_load);

  // Commands only from the owned slot, mode-register ones in initialization and power ones in a switch
  a_cmd_owned :
  assert property (@(posedge clk) disable iff (!rst_n) seq_cmd_valid |-> seq_own);

  a_cmd_code :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_cmd_valid |-> (seq_freq_busy ? ((seq_cmd_code == ARD_CMD_PREA) ||
    (seq_cmd_code == ARD_CMD_SRE) || (seq_cmd_code == ARD_CMD_SRX)) :
    ((seq_cmd_code == ARD_CMD_MRW) || (seq_cmd_code == ARD_CMD_MRR))));

  a_cmd_rank :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_cmd_valid && seq_cmd_rank[0] |-> csr_two_ranks);

  // Traffic never runs beside a sequence
  a_run_excl :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(seq_running && (seq_init_busy || seq_own || seq_quiesced)));

  a_done_state :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_init_done |-> !seq_init_busy && !seq_own);

  // The frequency request is raised only in a switch, with the slots owned, and held until answered
  a_freq_owned :
  assert property (@(posedge clk) disable iff (!rst_n) phy_freq_req |-> seq_freq_busy && seq_own);

  a_freq_busy_excl :
  assert property (@(posedge clk) disable iff (!rst_n) !(seq_freq_busy && seq_init_busy));

  a_freq_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_freq_done |-> !seq_freq_busy ##1 !seq_freq_done);

  a_freq_ack_drop :
  assert property (@(posedge clk) disable iff (!rst_n) phy_freq_req && phy_freq_ack |=> !phy_freq_req);

  // Follow the handshake at the pins. The PHY registers the request on its way out, and passes the
  // acknowledge in one cycle later and only while the request stood at the pins.
  reg pin_req_q;
  reg [16:0] pin_age_q;
  reg [15:0] pin_tout_q;
  reg acked_q;
  reg [1:0] ack_since_q;
  wire ack_new = phy_freq_ack && seq_freq_busy && !acked_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pin_req_q <= 1'b0;
      pin_age_q <= 17'd0;
      pin_tout_q <= 16'd0;
      acked_q <= 1'b0;
      ack_since_q <= 2'd0;
    end else begin
      pin_req_q <= phy_freq_req;
      if (phy_freq_req && !pin_req_q) begin
        pin_age_q  <= 17'd0;
        pin_tout_q <= csr_freq_timeout;
      end else if (pin_req_q && pin_age_q != 17'h1ffff) begin
        pin_age_q <= pin_age_q + 1'b1;
      end
      if (!seq_freq_busy) acked_q <= 1'b0;
      else if (phy_freq_ack) acked_q <= 1'b1;
      if (ack_new) ack_since_q <= 2'd1;
      else if (acked_q && ack_since_q != 2'd3) ack_since_q <= ack_since_q + 1'b1;
    end
  end

  // The request stands at the pins for at most TIMEOUT + 1 cycles, and without an acknowledge for
  // exactly that long
  a_freq_tout_len :
  assert property (@(posedge clk) disable iff (!rst_n)
    pin_req_q && (pin_tout_q != 16'd0) |-> pin_age_q <= {1'b0, pin_tout_q});

  a_freq_tout_end :
  assert property (@(posedge clk) disable iff (!rst_n)
    !pin_req_q && !phy_freq_req && $past(pin_req_q) && !acked_q |->
    (pin_tout_q != 16'd0) && (pin_age_q == {1'b0, pin_tout_q} + 17'd1));

  // Every acknowledge taken at the pins completes the switch on the target set, and the request
  // falls at the pins no later than three cycles after it
  a_freq_ack_load :
  assert property (@(posedge clk) disable iff (!rst_n)
    ack_new |=> seq_tim_load && (seq_tim_sel == seq_freq_set));

  a_freq_ack_fall :
  assert property (@(posedge clk) disable iff (!rst_n) ack_since_q == 2'd2 |-> !pin_req_q);

  a_freq_ack_no_err :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_freq_err && (seq_freq_cause == ARD_FREQ_CAUSE_TIMEOUT) |-> !acked_q);

  // A table command follows a cycle in which the slots were owned and no refresh was owed or held
  reg own_q;
  reg ref_free_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_q <= 1'b0;
      ref_free_q <= 1'b0;
    end else begin
      own_q <= seq_own;
      ref_free_q <= !ref_owed && !seq_ref_hold;
    end
  end

  a_table_owned :
  assert property (@(posedge clk) disable iff (!rst_n) seq_cmd_valid && !seq_freq_busy |-> own_q);

  a_table_ref :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_cmd_valid && !seq_freq_busy |-> ref_free_q);

  // Initialization starts on set 0, a cycle after the slots are taken
  a_init_set0 :
  assert property (@(posedge clk) disable iff (!rst_n)
    $rose(phy_init_start) |-> seq_tim_load && (seq_tim_sel == 2'd0));

  a_init_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
    $rose(phy_init_start) |-> seq_own && $past(seq_own));

  // Longest distance of the timing rules in a set, with B = 4
  function automatic int longest(input logic [511:0] tim);
    int f[32];
    int spans[$];
    int close;
    int result = 0;
    for (int i = 0; i < 32; i++) f[i] = int'(tim[i*16+:16]);
    spans = '{f[ARD_T_RCD], f[ARD_T_RPAB], f[ARD_T_RC], f[ARD_T_RRDL], f[ARD_T_RRDS], f[ARD_T_FAW],
              f[ARD_T_CCDL], f[ARD_T_CCDS], f[ARD_T_CCDMW], f[ARD_T_RTW], f[ARD_T_RFCAB],
              f[ARD_T_RFCPB], f[ARD_T_PBR2PBR], f[ARD_T_XP], f[ARD_T_XSR], f[ARD_T_SR], f[ARD_T_MRW],
              f[ARD_T_MRD], f[ARD_T_WDLAT] + 4 + f[ARD_T_WTRL], f[ARD_T_WDLAT] + 4 + f[ARD_T_WTRS],
              4 + f[ARD_T_RKRD], 4 + f[ARD_T_RKWR]};
    close = f[ARD_T_RAS];
    if (4 + f[ARD_T_RTP] > close) close = 4 + f[ARD_T_RTP];
    if (f[ARD_T_WDLAT] + 4 + f[ARD_T_WR] > close) close = f[ARD_T_WDLAT] + 4 + f[ARD_T_WR];
    spans.push_back(close + f[ARD_T_RPPB]);
    foreach (spans[i]) if (spans[i] > result) result = spans[i];
    return result;
  endfunction

  // A repeated initialization keeps the slots for the longest distance of set 0 after the start
  reg again_q;
  reg start_q;
  reg guarding_q;
  int since_q;
  int need_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      again_q <= 1'b0;
      start_q <= 1'b0;
      guarding_q <= 1'b0;
      since_q <= 0;
      need_q <= 0;
    end else begin
      start_q <= phy_init_start;
      if (seq_init_done) again_q <= 1'b1;
      if (phy_init_start && !start_q && again_q) begin
        guarding_q <= 1'b1;
        since_q <= 0;
      end else if (guarding_q) begin
        since_q <= since_q + 1;
        if (since_q == 0) need_q <= longest(csr_tim_act);
        else if (since_q >= need_q) guarding_q <= 1'b0;
      end
    end
  end

  // The table waits for the PHY, and the start falls only after the PHY has answered
  reg done_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) done_q <= 1'b0;
    else done_q <= phy_init_done;
  end

  a_table_after_phy :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_cmd_valid && !seq_freq_busy |-> !phy_init_start);

  a_init_fall :
  assert property (@(posedge clk) disable iff (!rst_n) start_q && !phy_init_start |-> done_q);

  a_init_guard :
  assert property (@(posedge clk) disable iff (!rst_n)
    guarding_q && ((since_q == 0) || (since_q < need_q)) |-> seq_own);

endmodule

bind ard_seq ard_seq_sva u_sva (
    .clk(clk),
    .rst_n(rst_n),
    .csr_two_ranks(csr_two_ranks),
    .csr_freq_timeout(csr_freq_timeout),
    .phy_init_done(phy_init_done),
    .phy_init_start(phy_init_start),
    .phy_freq_req(seq_freq_req),
    .phy_freq_ack(phy_freq_ack),
    .seq_freq_busy(seq_freq_busy),
    .seq_freq_done(seq_freq_done),
    .seq_freq_err(seq_freq_err),
    .seq_freq_cause(seq_freq_cause),
    .seq_freq_set(seq_freq_set),
    .seq_tim_sel(seq_tim_sel),
    .csr_tim_act(csr_tim_act),
    .seq_ref_hold(seq_ref_hold),
    .ref_owed(ref_owed),
    .seq_running(seq_running),
    .seq_init_busy(seq_init_busy),
    .seq_quiesced(seq_quiesced),
    .seq_init_done(seq_init_done),
    .seq_tim_load(seq_tim_load),
    .seq_own(seq_own),
    .seq_cmd_valid(seq_cmd_valid),
    .seq_cmd_code(seq_cmd_code),
    .seq_cmd_rank(seq_cmd_rank)
);
