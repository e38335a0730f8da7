// Address decoder

module ard_map_decode (
    input      [ 1:0] csr_bank_org,
    input             csr_two_ranks,
    input      [ 1:0] csr_map,
    input             csr_bl32,
    input      [ 4:0] csr_row_bits,
    input      [33:5] dec_addr,
    output reg        dec_rank,
    output reg [ 3:0] dec_bank,
    output reg [17:0] dec_row,
    output reg [ 5:0] dec_col
);

  // Only the geometry and map codes of the shared set are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "ard_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  wire        bank_four;
  reg  [ 3:0] bank_field;
  reg  [ 5:0] col_field;
  reg  [ 4:0] rank_field;
  reg  [17:0] row_field;
  reg  [17:0] row_mask;
  reg         rank_bit;

  assign bank_four = (csr_bank_org != ARD_ORG_8B);

  // Select bank and column fields
  always @(*) begin
    if (csr_map == ARD_MAP_CONT) begin
      bank_field = dec_addr[14:11];
      col_field  = {dec_addr[10:6], dec_addr[5] & ~csr_bl32};
    end else begin
      case ({
        csr_bl32, bank_four
      })
        2'b11: begin
          bank_field = dec_addr[9:6];
          col_field  = {dec_addr[14:10], 1'b0};
        end
        2'b10: begin
          bank_field = {1'b0, dec_addr[8:6]};
          col_field  = {dec_addr[13:9], 1'b0};
        end
        2'b01: begin
          bank_field = dec_addr[8:5];
          col_field  = dec_addr[14:9];
        end
        default: begin
          bank_field = {1'b0, dec_addr[7:5]};
          col_field  = dec_addr[13:8];
        end
      endcase
    end
    if (!bank_four) begin
      bank_field[3] = 1'b0;
    end
  end

  // Select row and rank fields
  always @(*) begin
    if (bank_four) begin
      row_field  = dec_addr[32:15];
      rank_field = dec_addr[33:29];
    end else begin
      row_field  = dec_addr[31:14];
      rank_field = dec_addr[32:28];
    end
    case (csr_row_bits)
      5'd14: begin
        row_mask = 18'h03fff;
        rank_bit = rank_field[0];
      end
      5'd15: begin
        row_mask = 18'h07fff;
        rank_bit = rank_field[1];
      end
      5'd16: begin
        row_mask = 18'h0ffff;
        rank_bit = rank_field[2];
      end
      5'd17: begin
        row_mask = 18'h1ffff;
        rank_bit = rank_field[3];
      end
      default: begin
        row_mask = 18'h3ffff;
        rank_bit = rank_field[4];
      end
    endcase
  end

  // Apply the XOR hash
  always @(*) begin
    dec_row  = row_field & row_mask;
    dec_col  = col_field;
    dec_bank = bank_field;
    dec_rank = csr_two_ranks & rank_bit;
    if (csr_map == ARD_MAP_XOR) begin
      if (bank_four) begin
        dec_bank = bank_field ^ dec_row[3:0];
        dec_rank = csr_two_ranks & (rank_bit ^ dec_row[4]);
      end else begin
        dec_bank = bank_field ^ {1'b0, dec_row[2:0]};
        dec_rank = csr_two_ranks & (rank_bit ^ dec_row[3]);
      end
    end
  end

endmodule
