// Reset synchronizer, asynchronous assert and synchronous release

module ard_rst_sync (
    input  clk,
    input  rst_n,
    output rst_sync_n
);

  reg rst_meta_q;
  reg rst_out_q;

  // Release after two edges
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rst_meta_q <= 1'b0;
      rst_out_q  <= 1'b0;
    end else begin
      rst_meta_q <= 1'b1;
      rst_out_q  <= rst_meta_q;
    end
  end

  assign rst_sync_n = rst_out_q;

endmodule
