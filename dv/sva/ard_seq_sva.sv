// Sequencer checker

module ard_seq_sva (
    input       clk,
    input       rst_n,
    input       csr_two_ranks,
    input       phy_init_done,
    input       phy_init_start,
    input       phy_freq_req,
    input       phy_freq_ack,
    input       seq_freq_busy,
    input       seq_freq_done,
    input       seq_running,
    input       seq_init_busy,
    input       seq_quiesced,
    input       seq_init_done,
    input       seq_tim_load,
    input       seq_own,
    input       seq_cmd_valid,
    input [3:0] seq_cmd_code,
    input [0:0] seq_cmd_rank
);

  `include "ard_defs.vh"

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

endmodule

bind ard_seq ard_seq_sva u_sva (
    .clk(clk),
    .rst_n(rst_n),
    .csr_two_ranks(csr_two_ranks),
    .phy_init_done(phy_init_done),
    .phy_init_start(phy_init_start),
    .phy_freq_req(seq_freq_req),
    .phy_freq_ack(phy_freq_ack),
    .seq_freq_busy(seq_freq_busy),
    .seq_freq_done(seq_freq_done),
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
