// Timing down-counter with an outside compare

module ard_bnk_tmr #(
    parameter W = 10
) (
    input          clk,
    input          rst_n,
    input          load,
    input  [W-1:0] load_val,
    input          load_later,
    input          load_zero,
    output [W-1:0] cnt,
    output         zero,
    output         near
);

  // Near means zero within three cycles, as in the plain counter
  localparam [W-1:0] NEAR_MAX = 3;

  reg  [W-1:0] cnt_q;
  wire         cnt_zero = (cnt_q == {W{1'b0}});
  wire [W-1:0] cnt_dec = cnt_zero ? {W{1'b0}} : cnt_q - 1'b1;

  // Keep the later of the running and the new limit. The caller compares each candidate load
  // with the count before it picks one, because the pick arrives late in the cycle.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_q <= {W{1'b0}};
    end else if (load && load_later) begin
      cnt_q <= load_val;
    end else begin
      cnt_q <= cnt_dec;
    end
  end

  // Register the zero flag from the next count. The row checks read it first thing in the cycle,
  // and a compare there would wait on the count's wide fan-out. The caller flags a zero load
  // beside its compares, for the same reason as the later flag.
  reg zero_q;
  wire dec_zero = (cnt_q <= {{(W - 1) {1'b0}}, 1'b1});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zero_q <= 1'b1;
    end else if (load && load_later) begin
      zero_q <= load_zero;
    end else begin
      zero_q <= dec_zero;
    end
  end

  assign cnt  = cnt_q;
  assign zero = zero_q;
  assign near = (cnt_q <= NEAR_MAX);

endmodule
