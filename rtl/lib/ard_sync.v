// Two-flop synchronizer

module ard_sync #(
    parameter WIDTH = 1
) (
    input                  clk,
    input                  rst_n,
    input      [WIDTH-1:0] async_in,
    output     [WIDTH-1:0] sync_out
);

  reg [WIDTH-1:0] sync_meta_q;
  reg [WIDTH-1:0] sync_out_q;

  // Sample twice
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_meta_q <= {WIDTH{1'b0}};
      sync_out_q  <= {WIDTH{1'b0}};
    end else begin
      sync_meta_q <= async_in;
      sync_out_q  <= sync_meta_q;
    end
  end

  assign sync_out = sync_out_q;

endmodule
