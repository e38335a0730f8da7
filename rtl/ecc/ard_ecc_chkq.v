// Check-byte FIFO in read command order

module ard_ecc_chkq #(
    parameter WIDTH = 95,
    parameter DEPTH = 32,
    parameter PTR_W = 5
) (
    input              clk,
    input              rst_n,
    input              clear,
    input              push,
    input  [WIDTH-1:0] push_data,
    input              pop,
    output             head_valid,
    output [WIDTH-1:0] head_data,
    output             full
);

  reg [WIDTH-1:0] fifo_data_q[0:DEPTH-1];
  reg [PTR_W:0] fifo_wr_ptr_q;
  reg [PTR_W:0] fifo_rd_ptr_q;

  assign head_valid = (fifo_wr_ptr_q != fifo_rd_ptr_q);
  assign head_data = fifo_data_q[fifo_rd_ptr_q[PTR_W-1:0]];
  assign full = (fifo_wr_ptr_q[PTR_W] != fifo_rd_ptr_q[PTR_W]) &&
      (fifo_wr_ptr_q[PTR_W-1:0] == fifo_rd_ptr_q[PTR_W-1:0]);

  // Move the pointers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_wr_ptr_q <= {(PTR_W + 1) {1'b0}};
      fifo_rd_ptr_q <= {(PTR_W + 1) {1'b0}};
    end else if (clear) begin
      fifo_wr_ptr_q <= {(PTR_W + 1) {1'b0}};
      fifo_rd_ptr_q <= {(PTR_W + 1) {1'b0}};
    end else begin
      if (push && !full) begin
        fifo_wr_ptr_q <= fifo_wr_ptr_q + 1'b1;
      end
      if (pop && head_valid) begin
        fifo_rd_ptr_q <= fifo_rd_ptr_q + 1'b1;
      end
    end
  end

  // Store the entry
  always @(posedge clk) begin
    if (push && !full) begin
      fifo_data_q[fifo_wr_ptr_q[PTR_W-1:0]] <= push_data;
    end
  end

endmodule
