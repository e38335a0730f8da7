// Timing-parameter sets and active copy

module ard_csr_tset (
    input              clk,
    input              rst_n,
    input              tset_wr_en,
    input      [  1:0] tset_wr_set,
    input      [  4:0] tset_wr_field,
    input      [ 15:0] tset_wr_data,
    input      [  1:0] tset_wr_strb,
    input      [  1:0] tset_rd_set,
    input      [  4:0] tset_rd_field,
    output reg [ 15:0] tset_rd_data,
    input              seq_tim_load,
    input      [  1:0] seq_tim_sel,
    output reg [511:0] csr_tim_act
);

  // Only the timing-set layout of the shared set is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "ard_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Test plan's timing set, field 31 first: 575 MHz, 400 MHz and 200 MHz
  localparam [ARD_TIM_BUS_W-1:0] TSET0_RESET = {
    16'd0,
    16'd0,
    16'd7,
    16'd17,
    16'd9,
    16'd6,
    16'd9,
    16'd166,
    16'd5,
    16'd280,
    16'd2244,
    16'd52,
    16'd81,
    16'd162,
    16'd2,
    16'd2,
    16'd16,
    16'd5,
    16'd20,
    16'd12,
    16'd4,
    16'd6,
    16'd2,
    16'd4,
    16'd12,
    16'd3,
    16'd3,
    16'd35,
    16'd25,
    16'd13,
    16'd11,
    16'd11
  };
  localparam [ARD_TIM_BUS_W-1:0] TSET1_RESET = {
    16'd0,
    16'd0,
    16'd5,
    16'd13,
    16'd6,
    16'd4,
    16'd6,
    16'd115,
    16'd3,
    16'd195,
    16'd1561,
    16'd36,
    16'd56,
    16'd112,
    16'd2,
    16'd2,
    16'd16,
    16'd3,
    16'd14,
    16'd10,
    16'd3,
    16'd4,
    16'd2,
    16'd4,
    16'd8,
    16'd2,
    16'd2,
    16'd24,
    16'd17,
    16'd9,
    16'd8,
    16'd8
  };
  localparam [ARD_TIM_BUS_W-1:0] TSET2_RESET = {
    16'd0,
    16'd0,
    16'd4,
    16'd9,
    16'd3,
    16'd2,
    16'd3,
    16'd58,
    16'd2,
    16'd97,
    16'd780,
    16'd18,
    16'd28,
    16'd56,
    16'd2,
    16'd2,
    16'd16,
    16'd2,
    16'd7,
    16'd7,
    16'd2,
    16'd2,
    16'd2,
    16'd4,
    16'd4,
    16'd1,
    16'd1,
    16'd12,
    16'd9,
    16'd5,
    16'd4,
    16'd4
  };

  reg [ARD_TIM_BUS_W-1:0] tset0_q;
  reg [ARD_TIM_BUS_W-1:0] tset1_q;
  reg [ARD_TIM_BUS_W-1:0] tset2_q;
  reg [ARD_TIM_BUS_W-1:0] tset_rd_word;
  wire [ARD_TIM_W-1:0] tset_wr_bits;
  integer field_idx;

  assign tset_wr_bits = {{8{tset_wr_strb[1]}}, {8{tset_wr_strb[0]}}};

  // Write one field under its byte strobes
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tset0_q <= TSET0_RESET;
      tset1_q <= TSET1_RESET;
      tset2_q <= TSET2_RESET;
    end else begin
      // Decode the field per register, so the merge reads no field through the address
      for (field_idx = 0; field_idx < ARD_TIM_N; field_idx = field_idx + 1) begin
        if (tset_wr_en && (tset_wr_field == field_idx[4:0])) begin
          case (tset_wr_set)
            2'd0: begin
              tset0_q[field_idx*ARD_TIM_W+:ARD_TIM_W] <=
                  (tset0_q[field_idx*ARD_TIM_W+:ARD_TIM_W] & ~tset_wr_bits) |
                  (tset_wr_data & tset_wr_bits);
            end
            2'd1: begin
              tset1_q[field_idx*ARD_TIM_W+:ARD_TIM_W] <=
                  (tset1_q[field_idx*ARD_TIM_W+:ARD_TIM_W] & ~tset_wr_bits) |
                  (tset_wr_data & tset_wr_bits);
            end
            2'd2: begin
              tset2_q[field_idx*ARD_TIM_W+:ARD_TIM_W] <=
                  (tset2_q[field_idx*ARD_TIM_W+:ARD_TIM_W] & ~tset_wr_bits) |
                  (tset_wr_data & tset_wr_bits);
            end
            default: ;
          endcase
        end
      end
    end
  end

  // Read one field
  always @(*) begin
    case (tset_rd_set)
      2'd0: tset_rd_word = tset0_q;
      2'd1: tset_rd_word = tset1_q;
      default: tset_rd_word = tset2_q;
    endcase
    tset_rd_data = tset_rd_word[{tset_rd_field, 4'b0000}+:ARD_TIM_W];
  end

  // Load the active copy; a load of set 3 is ignored
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_tim_act <= TSET0_RESET;
    end else if (seq_tim_load) begin
      case (seq_tim_sel)
        2'd0: csr_tim_act <= tset0_q;
        2'd1: csr_tim_act <= tset1_q;
        2'd2: csr_tim_act <= tset2_q;
        default: ;
      endcase
    end
  end

endmodule
