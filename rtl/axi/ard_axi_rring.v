// Read port line ring

module ard_axi_rring #(
    parameter RING_N = 32,
    parameter RING_W = 5
) (
    input                   clk,
    input                   rst_n,
    input                   rs_line_push,
    input      [       6:0] rs_line_data,
    output                  rs_line_full,
    input                   line_pop,
    input      [RING_W-1:0] re_pos_q,
    output reg [RING_W-1:0] rg_alloc,
    output     [RING_W-1:0] pos_link,
    output     [       6:0] line_pos,
    output     [       6:0] line_link
);

  // Reserved lines. Each position links to the next line of its burst and is freed once returned.
  reg [     RING_N*7-1:0] rg_line_q;
  reg [RING_N*RING_W-1:0] rg_link_q;
  reg [       RING_N-1:0] rg_held_q;
  reg [       RING_W-1:0] rg_prev_q;
  reg                     rg_ret_q;
  reg [       RING_W-1:0] rg_ret_pos_q;
  reg [         RING_W:0] rg_fill_q;
  reg                     rg_full_q;

  assign rs_line_full = rg_full_q;

  // Fill the lowest free ring position
  integer rv;

  always @(*) begin
    rg_alloc = {RING_W{1'b0}};
    for (rv = RING_N - 1; rv >= 0; rv = rv - 1) begin
      if (!rg_held_q[rv]) begin
        rg_alloc = rv[RING_W-1:0];
      end
    end
  end

  // Read both positions that the running burst can move to
  assign pos_link  = rg_link_q[re_pos_q*RING_W+:RING_W];
  assign line_pos  = rg_line_q[re_pos_q*7+:7];
  assign line_link = rg_line_q[pos_link*7+:7];

  always @(posedge clk) begin
    if (rs_line_push) begin
      rg_line_q[rg_alloc*7+:7] <= rs_line_data;
      rg_link_q[rg_prev_q*RING_W+:RING_W] <= rg_alloc;
    end
  end

  // Ring positions: hold on split, free in the cycle after the line was returned, which keeps the
  // late beat decision off the full flag. The fill count and the full flag are kept in registers,
  // because the split unit's line push depends on the flag in the same cycle.
  wire [RING_W:0] rg_fill_next = rg_fill_q + {{RING_W{1'b0}}, rs_line_push} -
      {{RING_W{1'b0}}, rg_ret_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_held_q    <= {RING_N{1'b0}};
      rg_prev_q    <= {RING_W{1'b0}};
      rg_ret_q     <= 1'b0;
      rg_ret_pos_q <= {RING_W{1'b0}};
      rg_fill_q    <= {(RING_W + 1) {1'b0}};
      rg_full_q    <= 1'b0;
    end else begin
      rg_fill_q <= rg_fill_next;
      rg_full_q <= (rg_fill_next == RING_N[RING_W:0]);
      rg_ret_q  <= line_pop;
      if (line_pop) begin
        rg_ret_pos_q <= re_pos_q;
      end
      if (rs_line_push) begin
        rg_held_q[rg_alloc] <= 1'b1;
        rg_prev_q <= rg_alloc;
      end
      if (rg_ret_q) begin
        rg_held_q[rg_ret_pos_q] <= 1'b0;
      end
    end
  end

endmodule
