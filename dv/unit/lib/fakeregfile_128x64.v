// Register-file macro simulation model

module fakeregfile_128x64 (
    input             rclk,
    input             wclk,
    input             ren_in,
    input             wen_in,
    input      [ 6:0] raddr_in,
    input      [ 6:0] waddr_in,
    input      [63:0] wdata_in,
    input      [63:0] wmask_in,
    output reg [63:0] rdata_out
);

  reg [63:0] mem_q[0:127];

  // Write the bits selected by the mask
  always @(posedge wclk) begin
    if (wen_in) begin
      mem_q[waddr_in] <= (mem_q[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Read one cycle after the address; a read of the word being written returns unknown data
  always @(posedge rclk) begin
    if (ren_in) begin
      if (wen_in && (waddr_in == raddr_in)) begin
        rdata_out <= {64{1'bx}};
      end else begin
        rdata_out <= mem_q[raddr_in];
      end
    end
  end

endmodule
