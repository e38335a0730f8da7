// Row-command offer checker

module ard_sch_offer_sva #(
    parameter int ENT_N = 96,
    parameter int ENT_W = 7
) (
    input             clk,
    input             rst_n,
    input             row_valid,
    input             row_entry_cmd_q,
    input [ENT_W-1:0] row_entry,
    input             row_taken,
    input [ENT_N-1:0] ent_due,
    input [ENT_N-1:0] ent_aged,
    input [ENT_N-1:0] ent_ll
);

  // Note each offered PRE or ACT of an entry, whether it issued, and the entries of the lowest class
  wire             offer = row_valid && row_entry_cmd_q;
  reg              offer_q;
  reg  [ENT_W-1:0] entry_q;
  reg              issued_q;
  reg  [ENT_W-1:0] issued_entry_q;
  reg  [ENT_N-1:0] plain_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_q        <= 1'b0;
      entry_q        <= {ENT_W{1'b0}};
      issued_q       <= 1'b0;
      issued_entry_q <= {ENT_W{1'b0}};
      plain_q        <= {ENT_N{1'b0}};
    end else begin
      offer_q        <= offer;
      entry_q        <= row_entry;
      issued_q       <= offer_q && row_taken;
      issued_entry_q <= entry_q;
      plain_q        <= ~(ent_due | ent_aged | ent_ll);
    end
  end

  // An issued command is not offered again for its entry, whatever the entry's class
  a_issued_not_offered :
  assert property (@(posedge clk) disable iff (!rst_n) issued_q |-> !(offer && row_entry == issued_entry_q))
  else $error("entry %0d offered again two cycles after its PRE or ACT issued", issued_entry_q);

  // A command of the lowest class is not offered in two cycles in a row
  a_plain_not_repeated :
  assert property (@(posedge clk) disable iff (!rst_n)
      (offer && plain_q[row_entry]) |=> !(offer && row_entry == $past(row_entry)))
  else $error("entry %0d of the lowest class offered in two cycles in a row", $past(row_entry));

  // Another entry's command is offered in the cycle freed by an issue
  c_freed_cycle_used :
  cover property (@(posedge clk) disable iff (!rst_n) issued_q && offer && row_entry != issued_entry_q);

endmodule
