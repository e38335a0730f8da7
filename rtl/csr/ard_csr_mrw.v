// Mode-register table

module ard_csr_mrw (
    input         clk,
    input         rst_n,
    input         mrw_wr_en,
    input  [ 4:0] mrw_wr_idx,
    input  [31:0] mrw_wr_data,
    input  [ 3:0] mrw_wr_strb,
    input  [ 4:0] mrw_rd_idx,
    output [31:0] mrw_rd_data,
    input  [ 4:0] seq_mrw_idx,
    output [31:0] csr_mrw_entry
);

  // Only the table size of the register map is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "ard_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ENTRY_W = 32;

  // Bits 7:3 of an entry are not stored
  localparam [ENTRY_W-1:0] ENTRY_BITS = 32'hFFFF_FF07;

  reg [ENTRY_W-1:0] mrw_table_q[0:ARD_MRW_N-1];
  wire [ENTRY_W-1:0] mrw_wr_bits;

  integer entry_idx;

  assign mrw_wr_bits = {{8{mrw_wr_strb[3]}}, {8{mrw_wr_strb[2]}}, {8{mrw_wr_strb[1]}}, {8{mrw_wr_strb[0]}}} &
      ENTRY_BITS;

  // Write one entry under its byte strobes
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (entry_idx = 0; entry_idx < ARD_MRW_N; entry_idx = entry_idx + 1) begin
        mrw_table_q[entry_idx] <= {ENTRY_W{1'b0}};
      end
    end else begin
      // Decode the index per entry, so the merge reads no table word through the address
      for (entry_idx = 0; entry_idx < ARD_MRW_N; entry_idx = entry_idx + 1) begin
        if (mrw_wr_en && (mrw_wr_idx == entry_idx[4:0])) begin
          mrw_table_q[entry_idx] <= (mrw_table_q[entry_idx] & ~mrw_wr_bits) |
              (mrw_wr_data & mrw_wr_bits);
        end
      end
    end
  end

  // Register read and sequencer read
  assign mrw_rd_data   = mrw_table_q[mrw_rd_idx];
  assign csr_mrw_entry = mrw_table_q[seq_mrw_idx];

endmodule
