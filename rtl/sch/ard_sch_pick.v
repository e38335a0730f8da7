// Priority pick

module ard_sch_pick #(
    parameter N     = 8,
    parameter IDX_W = 3,
    parameter KEY_W = 10
) (
    input  [      N-1:0] req_valid,
    input  [N*KEY_W-1:0] req_key,
    output               pick_valid,
    output [      N-1:0] pick_hot,
    output [  IDX_W-1:0] pick_idx,
    output [  KEY_W-1:0] pick_key
);

  genvar i;
  genvar j;

  // Compare every pair of requests at once, so the pick takes one compare and an AND tree
  // instead of a compare per tree level. A request wins when it holds the larger key against
  // every other request, and breaks a tie against a higher index only.
  wire [N-1:0] win;
  generate
    for (i = 0; i < N; i = i + 1) begin : g_req
      wire [KEY_W-1:0] own_key = req_key[i*KEY_W+:KEY_W];
      wire [N-1:0] beats;
      for (j = 0; j < N; j = j + 1) begin : g_other
        if (j < i) begin : g_lower
          assign beats[j] = !req_valid[j] || (own_key > req_key[j*KEY_W+:KEY_W]);
        end else if (j > i) begin : g_higher
          assign beats[j] = !req_valid[j] || (own_key >= req_key[j*KEY_W+:KEY_W]);
        end else begin : g_self
          assign beats[j] = 1'b1;
        end
      end
      assign win[i] = req_valid[i] && (&beats);
    end
  endgenerate

  // Encode the one-hot winner
  reg [IDX_W-1:0] win_idx;
  reg [KEY_W-1:0] win_key;
  integer n;
  always @* begin
    win_idx = {IDX_W{1'b0}};
    win_key = {KEY_W{1'b0}};
    for (n = 0; n < N; n = n + 1) begin
      win_idx = win_idx | ({IDX_W{win[n]}} & n[IDX_W-1:0]);
      win_key = win_key | ({KEY_W{win[n]}} & req_key[n*KEY_W+:KEY_W]);
    end
  end

  assign pick_valid = |req_valid;
  assign pick_hot   = win;
  assign pick_idx   = win_idx;
  assign pick_key   = win_key;

endmodule
