// One-or-more and two-or-more detector

module ard_sch_any2 #(
    parameter N = 128
) (
    input  [N-1:0] req,
    output         any,
    output         multi
);

  localparam NODES = 2 * N - 1;

  wire [NODES-1:0] node_any;
  wire [NODES-1:0] node_multi;

  genvar i;

  // Place requests at the leaves
  generate
    for (i = 0; i < N; i = i + 1) begin : g_leaf
      assign node_any[N-1+i]   = req[i];
      assign node_multi[N-1+i] = 1'b0;
    end
  endgenerate

  // Combine pairs
  generate
    for (i = 0; i < N - 1; i = i + 1) begin : g_node
      assign node_any[i] = node_any[2*i+1] || node_any[2*i+2];
      assign node_multi[i] = node_multi[2*i+1] || node_multi[2*i+2] ||
          (node_any[2*i+1] && node_any[2*i+2]);
    end
  endgenerate

  assign any   = node_any[0];
  assign multi = node_multi[0];

endmodule
