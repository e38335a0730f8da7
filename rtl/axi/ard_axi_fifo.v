// Small shift-register FIFO

module ard_axi_fifo #(
    parameter WIDTH = 8,
    parameter DEPTH = 4,
    parameter CNT_W = 3
) (
    input              clk,
    input              rst_n,
    input              push,
    input  [WIDTH-1:0] push_data,
    input              pop,
    output             head_valid,
    output [WIDTH-1:0] head_data,
    output             full
);

  reg     [    WIDTH*DEPTH-1:0] fifo_data_q;
  reg     [          CNT_W-1:0] fifo_count_q;
  wire    [WIDTH*(DEPTH+1)-1:0] fifo_shift = {{WIDTH{1'b0}}, fifo_data_q};
  wire                          fifo_pop = pop && (fifo_count_q != {CNT_W{1'b0}});
  wire                          fifo_push = push && (fifo_count_q != DEPTH[CNT_W-1:0]);
  wire    [          CNT_W-1:0] fifo_count_up = fifo_count_q + {{(CNT_W - 1) {1'b0}}, 1'b1};
  wire    [          CNT_W-1:0] fifo_count_down = fifo_count_q - {{(CNT_W - 1) {1'b0}}, 1'b1};
  wire    [          CNT_W-1:0] fifo_wr_idx = fifo_pop ? fifo_count_down : fifo_count_q;
  integer                       entry;

  // Count entries
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_count_q <= {CNT_W{1'b0}};
    end else begin
      if (fifo_push && !fifo_pop) begin
        fifo_count_q <= fifo_count_up;
      end else if (fifo_pop && !fifo_push) begin
        fifo_count_q <= fifo_count_down;
      end
    end
  end

  // Shift on pop, write behind the last entry
  always @(posedge clk) begin
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      if (fifo_push && (fifo_wr_idx == entry[CNT_W-1:0])) begin
        fifo_data_q[entry*WIDTH+:WIDTH] <= push_data;
      end else if (fifo_pop) begin
        fifo_data_q[entry*WIDTH+:WIDTH] <= fifo_shift[(entry+1)*WIDTH+:WIDTH];
      end
    end
  end

  assign head_valid = (fifo_count_q != {CNT_W{1'b0}});
  assign head_data  = fifo_data_q[WIDTH-1:0];
  assign full       = (fifo_count_q == DEPTH[CNT_W-1:0]);

endmodule
