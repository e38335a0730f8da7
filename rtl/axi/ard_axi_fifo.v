// Small FIFO with a registered head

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

  // The head sits in a register of its own and the other entries in a ring behind it. A pop then
  // loads only the head, and a push writes the ring slot of its pointer whether or not a pop comes,
  // so the pop, which is late in the cycle, selects no wider than one entry.
  localparam BODY_N = DEPTH - 1;
  localparam [CNT_W-1:0] BODY_LAST = BODY_N - 1;

  reg [WIDTH-1:0] fifo_head_q;
  reg [WIDTH*BODY_N-1:0] fifo_body_q;
  reg [CNT_W-1:0] fifo_count_q;
  reg [CNT_W-1:0] fifo_rd_ptr_q;
  reg [CNT_W-1:0] fifo_wr_ptr_q;
  wire fifo_empty = (fifo_count_q == {CNT_W{1'b0}});
  wire fifo_one = (fifo_count_q == {{(CNT_W - 1) {1'b0}}, 1'b1});
  wire fifo_pop = pop && !fifo_empty;
  wire fifo_push = push && (fifo_count_q != DEPTH[CNT_W-1:0]);
  wire [CNT_W-1:0] fifo_count_up = fifo_count_q + {{(CNT_W - 1) {1'b0}}, 1'b1};
  wire [CNT_W-1:0] fifo_count_down = fifo_count_q - {{(CNT_W - 1) {1'b0}}, 1'b1};
  wire [      CNT_W-1:0] fifo_rd_next = (fifo_rd_ptr_q == BODY_LAST) ? {CNT_W{1'b0}} :
      fifo_rd_ptr_q + {{(CNT_W - 1) {1'b0}}, 1'b1};
  wire [      CNT_W-1:0] fifo_wr_next = (fifo_wr_ptr_q == BODY_LAST) ? {CNT_W{1'b0}} :
      fifo_wr_ptr_q + {{(CNT_W - 1) {1'b0}}, 1'b1};
  reg [WIDTH-1:0] fifo_body_head;
  integer entry;

  // Read the oldest ring entry
  always @(*) begin
    fifo_body_head = fifo_body_q[WIDTH-1:0];
    for (entry = 1; entry < BODY_N; entry = entry + 1) begin
      if (fifo_rd_ptr_q == entry[CNT_W-1:0]) begin
        fifo_body_head = fifo_body_q[entry*WIDTH+:WIDTH];
      end
    end
  end

  // Count entries and move the ring pointers
  // A push into a FIFO of one entry that pops in the same cycle goes to the head, and its copy in
  // the ring is left behind the write pointer.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_count_q  <= {CNT_W{1'b0}};
      fifo_rd_ptr_q <= {CNT_W{1'b0}};
      fifo_wr_ptr_q <= {CNT_W{1'b0}};
    end else begin
      if (fifo_push && !fifo_pop) begin
        fifo_count_q <= fifo_count_up;
      end else if (fifo_pop && !fifo_push) begin
        fifo_count_q <= fifo_count_down;
      end
      if (fifo_pop && !fifo_one) begin
        fifo_rd_ptr_q <= fifo_rd_next;
      end
      if (fifo_push && !fifo_empty && !(fifo_pop && fifo_one)) begin
        fifo_wr_ptr_q <= fifo_wr_next;
      end
    end
  end

  // Write the ring behind the head, and load the head on a pop or into an empty FIFO
  always @(posedge clk) begin
    for (entry = 0; entry < BODY_N; entry = entry + 1) begin
      if (fifo_push && !fifo_empty && (fifo_wr_ptr_q == entry[CNT_W-1:0])) begin
        fifo_body_q[entry*WIDTH+:WIDTH] <= push_data;
      end
    end
    if (fifo_pop || (fifo_push && fifo_empty)) begin
      fifo_head_q <= (fifo_empty || fifo_one) ? push_data : fifo_body_head;
    end
  end

  assign head_valid = !fifo_empty;
  assign head_data  = fifo_head_q;
  assign full       = (fifo_count_q == DEPTH[CNT_W-1:0]);

endmodule
