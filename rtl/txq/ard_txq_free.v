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

  reg     [N-1:0] search_map;
  reg     [W-1:0] search_idx;
  reg             search_any;
  integer         entry;

  // Search the free map, skipping the entry handed out this cycle
  always @* begin
    search_map = free_map;
    if (take) begin
      search_map[next_idx_q] = 1'b0;
    end
    search_idx = {W{1'b0}};
    search_any = 1'b0;
    for (entry = N - 1; entry >= 0; entry = entry - 1) begin
      if (search_map[entry]) begin
        search_idx = entry[W-1:0];
        search_any = 1'b1;
      end
    end
  end

  // Hold a valid pointer until its entry is taken
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_idx_q   <= {W{1'b0}};
      next_valid_q <= 1'b0;
    end else if (take || !next_valid_q) begin
      next_idx_q   <= search_idx;
      next_valid_q <= search_any;
    end
  end

endmodule
