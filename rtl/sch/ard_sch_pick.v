// Priority pick tree

module ard_sch_pick #(
    parameter N     = 8,
    parameter IDX_W = 3,
    parameter KEY_W = 10
) (
    input  [      N-1:0] req_valid,
    input  [N*KEY_W-1:0] req_key,
    output               pick_valid,
    output [  IDX_W-1:0] pick_idx,
    output [  KEY_W-1:0] pick_key
);

  localparam NODES = 2 * N - 1;

  wire [      NODES-1:0] node_valid;
  wire [NODES*KEY_W-1:0] node_key;
  wire [NODES*IDX_W-1:0] node_idx;

  genvar i;

  // Place requests at the leaves
  generate
    for (i = 0; i < N; i = i + 1) begin : g_leaf
      assign node_valid[N-1+i] = req_valid[i];
      assign node_key[(N-1+i)*KEY_W+:KEY_W] = req_key[i*KEY_W+:KEY_W];
      localparam [IDX_W-1:0] LEAF_IDX = i;
      assign node_idx[(N-1+i)*IDX_W+:IDX_W] = LEAF_IDX;
    end
  endgenerate

  // Keep the larger key, the lower index on a tie
  generate
    for (i = 0; i < N - 1; i = i + 1) begin : g_node
      wire             left_valid = node_valid[2*i+1];
      wire             right_valid = node_valid[2*i+2];
      wire [KEY_W-1:0] left_key = node_key[(2*i+1)*KEY_W+:KEY_W];
      wire [KEY_W-1:0] right_key = node_key[(2*i+2)*KEY_W+:KEY_W];
      wire             take_left = left_valid && (!right_valid || left_key >= right_key);
      assign node_valid[i] = left_valid || right_valid;
      assign node_key[i*KEY_W+:KEY_W] = take_left ? left_key : right_key;
      assign node_idx[i*IDX_W+:IDX_W] = take_left ? node_idx[(2*i+1)*IDX_W+:IDX_W] :
          node_idx[(2*i+2)*IDX_W+:IDX_W];
    end
  endgenerate

  assign pick_valid = node_valid[0];
  assign pick_key   = node_key[0+:KEY_W];
  assign pick_idx   = node_idx[0+:IDX_W];

endmodule
