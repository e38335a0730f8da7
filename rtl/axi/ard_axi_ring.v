// Small pointer FIFO

module ard_axi_ring #(
    parameter WIDTH = 8,
    parameter DEPTH = 4,
    parameter PTR_W = 2,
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

  reg  [WIDTH*DEPTH-1:0] ring_data_q;
  reg  [      PTR_W-1:0] ring_rd_q;
  reg  [      PTR_W-1:0] ring_wr_q;
  reg  [      CNT_W-1:0] ring_count_q;
  wire                   ring_pop = pop && (ring_count_q != {CNT_W{1'b0}});
  wire                   ring_push = push && (ring_count_q != DEPTH[CNT_W-1:0]);
  integer                entry;

  // Move the pointers and count entries
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_rd_q    <= {PTR_W{1'b0}};
      ring_wr_q    <= {PTR_W{1'b0}};
      ring_count_q <= {CNT_W{1'b0}};
    end else begin
      if (ring_pop) begin
        ring_rd_q <= ring_rd_q + 1'b1;
      end
      if (ring_push) begin
        ring_wr_q <= ring_wr_q + 1'b1;
      end
      ring_count_q <= ring_count_q + {{(CNT_W - 1) {1'b0}}, ring_push} -
          {{(CNT_W - 1) {1'b0}}, ring_pop};
    end
  end

  // Write at the tail. A pop only moves the read pointer, so it drives no data enable.
  always @(posedge clk) begin
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      if (ring_push && (ring_wr_q == entry[PTR_W-1:0])) begin
        ring_data_q[entry*WIDTH+:WIDTH] <= push_data;
      end
    end
  end

  assign head_valid = (ring_count_q != {CNT_W{1'b0}});
  assign head_data  = ring_data_q[ring_rd_q*WIDTH+:WIDTH];
  assign full       = (ring_count_q == DEPTH[CNT_W-1:0]);

endmodule
