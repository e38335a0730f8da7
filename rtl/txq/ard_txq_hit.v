// Entry row-hit tracking

module ard_txq_hit (
    hit_now,
    entry_rank,
    entry_bank,
    entry_row,
    ev_valid,
    ev_code,
    ev_rank,
    ev_bank,
    ev_row,
    ev_ap,
    hit_next
);

  // Only widths and command codes of the shared set are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "ard_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input hit_now;
  input [ARD_RANK_W-1:0] entry_rank;
  input [ARD_BANK_W-1:0] entry_bank;
  input [ARD_ROW_W-1:0] entry_row;
  input [1:0] ev_valid;
  input [2*ARD_CMD_W-1:0] ev_code;
  input [2*ARD_RANK_W-1:0] ev_rank;
  input [2*ARD_BANK_W-1:0] ev_bank;
  input [2*ARD_ROW_W-1:0] ev_row;
  input [1:0] ev_ap;
  output reg hit_next;

  integer slot;
  reg [ARD_CMD_W-1:0] code;

  // Apply both event slots in order
  always @* begin
    hit_next = hit_now;
    for (slot = 0; slot < 2; slot = slot + 1) begin
      code = ev_code[slot*ARD_CMD_W+:ARD_CMD_W];
      if (ev_valid[slot] && ev_rank[slot*ARD_RANK_W+:ARD_RANK_W] == entry_rank) begin
        if (code == ARD_CMD_PREA || code == ARD_CMD_REFAB) begin
          hit_next = 1'b0;
        end else if (ev_bank[slot*ARD_BANK_W+:ARD_BANK_W] == entry_bank) begin
          if (code == ARD_CMD_ACT) begin
            hit_next = ev_row[slot*ARD_ROW_W+:ARD_ROW_W] == entry_row;
          end else if (code == ARD_CMD_PRE) begin
            hit_next = 1'b0;
          end else if ((code == ARD_CMD_RD || code == ARD_CMD_WR || code == ARD_CMD_MWR)
                       && ev_ap[slot]) begin
            hit_next = 1'b0;
          end
        end
      end
    end
  end

endmodule
