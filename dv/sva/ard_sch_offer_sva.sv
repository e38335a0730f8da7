// Row-command offer checker

module ard_sch_offer_sva #(
    parameter int ENT_N = 96,
    parameter int ENT_W = 7,
    parameter int NBANK = 16,
    parameter int BANK_W = 4,
    parameter int CMD_W = 4,
    parameter int GRPS = 12,
    parameter int GRPS_PAD = 16,
    parameter int GRP_W = 3,
    parameter int KEY_W = 11,
    parameter logic [CMD_W-1:0] CMD_ACT = 4'd1,
    parameter logic [CMD_W-1:0] CMD_PRE = 4'd5
) (
    input                     clk,
    input                     rst_n,
    input                     row_valid,
    input [        CMD_W-1:0] row_code,
    input [       BANK_W-1:0] row_bank,
    input                     row_entry_cmd_q,
    input [        ENT_W-1:0] row_entry,
    input                     row_taken,
    input [        NBANK-1:0] bank_open,
    input [        ENT_N-1:0] ent_due,
    input [        ENT_N-1:0] ent_aged,
    input [        ENT_N-1:0] ent_ll,
    input [         GRPS-1:0] r1_valid_q,
    input [   GRPS*KEY_W-1:0] r1_key_q,
    input [   GRPS*GRP_W-1:0] r1_idx_q,
    input [     GRPS_PAD-1:0] grp_drop,
    input                     entry_go
);

  // Note each offered PRE or ACT of an entry, the state of its bank, and the entries of the lowest class
  wire             offer = row_valid && row_entry_cmd_q;
  wire [ENT_N-1:0] plain = ~(ent_due | ent_aged | ent_ll);
  reg              offer_q;
  reg              offer_qq;
  reg  [ENT_W-1:0] entry_q;
  reg  [ENT_W-1:0] entry_qq;
  reg  [CMD_W-1:0] code_q;
  reg  [BANK_W-1:0] bank_q;
  reg              open_q;
  reg              issued_q;
  reg  [ENT_W-1:0] issued_entry_q;
  reg  [ENT_N-1:0] plain_q;
  reg              offer_plain_q;
  reg              offer_plain_qq;
  reg              offer_plain_both_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_q            <= 1'b0;
      offer_qq           <= 1'b0;
      entry_q            <= {ENT_W{1'b0}};
      entry_qq           <= {ENT_W{1'b0}};
      code_q             <= {CMD_W{1'b0}};
      bank_q             <= {BANK_W{1'b0}};
      open_q             <= 1'b0;
      issued_q           <= 1'b0;
      issued_entry_q     <= {ENT_W{1'b0}};
      plain_q            <= {ENT_N{1'b0}};
      offer_plain_q      <= 1'b0;
      offer_plain_qq     <= 1'b0;
      offer_plain_both_q <= 1'b0;
    end else begin
      offer_q            <= offer;
      offer_qq           <= offer_q;
      entry_q            <= row_entry;
      entry_qq           <= entry_q;
      code_q             <= row_code;
      bank_q             <= row_bank;
      open_q             <= bank_open[row_bank];
      issued_q           <= issued;
      issued_entry_q     <= entry_q;
      plain_q            <= plain;
      offer_plain_q      <= offer && plain[row_entry];
      offer_plain_qq     <= offer_plain_q;
      offer_plain_both_q <= offer && plain[row_entry] && plain_q[row_entry];
    end
  end

  // Tell from the bank's own state whether the offer of the previous cycle issued. An ACT is the only
  // command that opens a bank. A column command with auto-precharge can close the bank of a refused PRE,
  // so a PRE counts as issued only when the bank closed and the bank unit reports it.
  wire opened = !open_q && bank_open[bank_q];
  wire closed = open_q && !bank_open[bank_q];
  wire issued = offer_q && ((code_q == CMD_ACT && opened) || (code_q == CMD_PRE && closed && row_taken));

  // Check the bank unit's issue flag against the bank state
  a_taken_act :
  assert property (@(posedge clk) disable iff (!rst_n) (offer_q && code_q == CMD_ACT) |-> row_taken == opened)
  else $error("row_taken %0d for the ACT of entry %0d, bank opened %0d", row_taken, entry_q, opened);

  a_taken_pre :
  assert property (@(posedge clk) disable iff (!rst_n) (offer_q && code_q == CMD_PRE && row_taken) |-> closed)
  else $error("row_taken for the PRE of entry %0d, but its bank is still open", entry_q);

  // An issued command is not offered again for its entry, whatever the entry's class
  a_issued_not_offered :
  assert property (@(posedge clk) disable iff (!rst_n) issued_q |-> !(offer && row_entry == issued_entry_q))
  else $error("entry %0d offered again two cycles after its PRE or ACT issued", issued_entry_q);

  // A command of the lowest class is not offered in the next cycle, nor in the one after, issued or not
  a_plain_not_repeated :
  assert property (@(posedge clk) disable iff (!rst_n) offer_plain_both_q |-> !(offer && row_entry == entry_q))
  else $error("entry %0d of the lowest class offered in two cycles in a row", entry_q);

  a_plain_not_second :
  assert property (@(posedge clk) disable iff (!rst_n) offer_plain_qq |-> !(offer && row_entry == entry_qq))
  else $error("entry %0d of the lowest class offered again two cycles after its offer", entry_qq);

  // Stage two drops a due, aged or low-latency winner only when its own command issued in the previous
  // cycle, and look for a drop of the best winner in a cycle that still offers a command
  reg [GRPS-1:0] prio_dropped;
  reg top_dropped;
  reg [ENT_W-1:0] group_entry;
  reg [KEY_W-1:0] best_key;
  always @* begin
    prio_dropped = {GRPS{1'b0}};
    best_key = {KEY_W{1'b0}};
    for (int k = 0; k < GRPS; k++) begin
      if (r1_valid_q[k] && r1_key_q[k*KEY_W+:KEY_W] > best_key) best_key = r1_key_q[k*KEY_W+:KEY_W];
    end
    top_dropped = 1'b0;
    for (int k = 0; k < GRPS; k++) begin
      group_entry = {k[ENT_W-GRP_W-1:0], r1_idx_q[k*GRP_W+:GRP_W]};
      prio_dropped[k] = r1_valid_q[k] && grp_drop[k] && (r1_key_q[k*KEY_W+KEY_W-2+:2] != 2'b00) &&
          !(issued && group_entry == entry_q);
      if (r1_valid_q[k] && grp_drop[k] && r1_key_q[k*KEY_W+:KEY_W] == best_key) top_dropped = 1'b1;
    end
  end

  a_prio_kept :
  assert property (@(posedge clk) disable iff (!rst_n) prio_dropped == {GRPS{1'b0}})
  else $error("due, aged or low-latency group winner dropped from stage two (groups %h)", prio_dropped);

  // Another entry's command is offered in the cycle freed by an issue, and a drop of the best group
  // winner leaves a command to offer
  c_freed_cycle_used :
  cover property (@(posedge clk) disable iff (!rst_n) issued_q && offer && row_entry != issued_entry_q);

  c_top_dropped_go :
  cover property (@(posedge clk) disable iff (!rst_n) top_dropped && entry_go);

endmodule
