// 1R1W RAM, behavioral model

module ard_ram_1r1w #(
    parameter DEPTH  = 128,
    parameter WIDTH  = 128,
    parameter ADDR_W = 7
) (
    input                    clk,
    input                    wr_en,
    input       [ADDR_W-1:0] wr_addr,
    input       [WIDTH/8-1:0] wr_be,
    input       [ WIDTH-1:0] wr_data,
    input                    rd_en,
    input       [ADDR_W-1:0] rd_addr,
    output reg  [ WIDTH-1:0] rd_data
);

  localparam NBYTE = WIDTH / 8;

  reg [WIDTH-1:0] mem_q[0:DEPTH-1];
  integer byte_idx;

  // Write enabled bytes
  always @(posedge clk) begin
    if (wr_en) begin
      for (byte_idx = 0; byte_idx < NBYTE; byte_idx = byte_idx + 1) begin
        if (wr_be[byte_idx]) begin
          mem_q[wr_addr][byte_idx*8+:8] <= wr_data[byte_idx*8+:8];
        end
      end
    end
  end

  // Read one cycle after the address
  always @(posedge clk) begin
    if (rd_en) begin
      rd_data <= mem_q[rd_addr];
    end
  end

endmodule
