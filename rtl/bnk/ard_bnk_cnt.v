// Timing down-counter

module ard_bnk_cnt #(
    parameter W = 10
) (
    input          clk,
    input          rst_n,
    input          load,
    input  [W-1:0] load_val,
    output [W-1:0] cnt,
    output         zero,
    output         near
);

  // Near means zero within three cycles, which covers the export register and two pick stages
  localparam [W-1:0] NEAR_MAX = 3;

  reg  [W-1:0] cnt_q;
  wire         cnt_zero = (cnt_q == {W{1'b0}});
  wire [W-1:0] cnt_dec = cnt_zero ? {W{1'b0}} : cnt_q - 1'b1;

  // Keep the later of the running and the new limit. The new limit is compared with the count
  // before its decrement, so the compare does not wait on the subtract.
  wire         load_later = cnt_zero ? (load_val != {W{1'b0}}) : (load_val >= cnt_q);
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_q <= {W{1'b0}};
    end else if (load && load_later) begin
      cnt_q <= load_val;
    end else begin
      cnt_q <= cnt_dec;
    end
  end

  assign cnt  = cnt_q;
  assign zero = cnt_zero;
  assign near = (cnt_q <= NEAR_MAX);

endmodule
