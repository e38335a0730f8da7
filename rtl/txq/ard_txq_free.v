// Queue free-entry pointer

module ard_txq_free #(
    parameter N = 64,
    parameter W = 6
) (
    input              clk,
    input              rst_n,
    input      [N-1:0] free_map,
    input              take,
    output reg [W-1:0] next_idx_q,
    output reg         next_valid_q
);

  reg     [N-1:0] rest_map;
  reg     [W-1:0] first_idx;
  reg             first_any;
  reg     [W-1:0] rest_idx;
  reg             rest_any;
  integer         entry;

  // Search the free map with and without the entry handed out now
  // Both searches run from registers and take only picks the result, because take arrives late
  // from the insert checks.
  always @* begin
    rest_map = free_map;
    rest_map[next_idx_q] = 1'b0;
    first_idx = {W{1'b0}};
    first_any = 1'b0;
    rest_idx = {W{1'b0}};
    rest_any = 1'b0;
    for (entry = N - 1; entry >= 0; entry = entry - 1) begin
      if (free_map[entry]) begin
        first_idx = entry[W-1:0];
        first_any = 1'b1;
      end
      if (rest_map[entry]) begin
        rest_idx = entry[W-1:0];
        rest_any = 1'b1;
      end
    end
  end

  // Hold a valid pointer until its entry is taken
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_idx_q   <= {W{1'b0}};
      next_valid_q <= 1'b0;
    end else if (take) begin
      next_idx_q   <= rest_idx;
      next_valid_q <= rest_any;
    end else if (!next_valid_q) begin
      next_idx_q   <= first_idx;
      next_valid_q <= first_any;
    end
  end

endmodule
