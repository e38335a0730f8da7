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

  // Keep the later of the running and the new limit. The new limit is compared with the count
  // before its decrement, so the compare does not wait on the subtract.
  wire load_later = (load_val >= cnt);
  wire load_zero = (load_val == {W{1'b0}});

  ard_bnk_tmr #(
      .W(W)
  ) u_tmr (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (load),
      .load_val  (load_val),
      .load_later(load_later),
      .load_zero (load_zero),
      .cnt       (cnt),
      .zero      (zero),
      .near      (near)
  );

endmodule
