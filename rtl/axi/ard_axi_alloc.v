// Buffer line free list with per-port quota

module ard_axi_alloc #(
    parameter NLINE  = 128,
    parameter LINE_W = 7,
    parameter NPORT  = 8,
    parameter PORT_W = 3,
    parameter QUOTA  = 4
) (
    input                     clk,
    input                     rst_n,
    input  [       NPORT-1:0] alloc_req,
    output                    alloc_valid,
    output [      PORT_W-1:0] alloc_port,
    output [      LINE_W-1:0] alloc_line,
    input  [       NLINE-1:0] free_set,
    input  [        LINE_W:0] free_num,
    input  [     NPORT*2-1:0] free_port_num,
    output [NLINE*PORT_W-1:0] owner
);

  localparam CNT_W = LINE_W + 1;
  localparam [LINE_W+1:0] OWNER_W = PORT_W;

  reg     [       NLINE-1:0] alloc_free_map_q;
  reg     [       CNT_W-1:0] alloc_free_cnt_q;
  reg     [ NPORT*CNT_W-1:0] alloc_port_cnt_q;
  reg     [NLINE*PORT_W-1:0] alloc_owner_q;
  reg     [      PORT_W-1:0] alloc_rr_q;

  reg     [       CNT_W-1:0] alloc_reserve;
  reg                        alloc_shared_ok_q;
  reg                        alloc_cand_valid_q;
  reg     [      LINE_W-1:0] alloc_cand_q;
  reg     [       NPORT-1:0] alloc_elig;
  reg                        alloc_found;
  reg     [      PORT_W-1:0] alloc_pick;
  reg     [      PORT_W-1:0] alloc_idx;
  integer                    port;
  integer                    step;
  integer                    group;

  // Index of the first set bit of four; the fourth bit is implied when the low three are clear
  function [1:0] first4;
    input [2:0] bits;
    begin
      first4 = bits[0] ? 2'd0 : (bits[1] ? 2'd1 : (bits[2] ? 2'd2 : 2'd3));
    end
  endfunction

  // Lines still owed to ports below their quota, summed as a tree
  reg [NPORT*CNT_W-1:0] alloc_owed;

  always @(*) begin
    for (port = 0; port < NPORT; port = port + 1) begin
      alloc_owed[port*CNT_W+:CNT_W] = (alloc_port_cnt_q[port*CNT_W+:CNT_W] < QUOTA[CNT_W-1:0]) ?
          QUOTA[CNT_W-1:0] - alloc_port_cnt_q[port*CNT_W+:CNT_W] : {CNT_W{1'b0}};
    end
  end

  wire [CNT_W-1:0] owed_01 = alloc_owed[0*CNT_W+:CNT_W] + alloc_owed[1*CNT_W+:CNT_W];
  wire [CNT_W-1:0] owed_23 = alloc_owed[2*CNT_W+:CNT_W] + alloc_owed[3*CNT_W+:CNT_W];
  wire [CNT_W-1:0] owed_45 = alloc_owed[4*CNT_W+:CNT_W] + alloc_owed[5*CNT_W+:CNT_W];
  wire [CNT_W-1:0] owed_67 = alloc_owed[6*CNT_W+:CNT_W] + alloc_owed[7*CNT_W+:CNT_W];

  always @(*) begin
    alloc_reserve = (owed_01 + owed_23) + (owed_45 + owed_67);
  end

  // Lowest free line other than the current candidate, a tree of four-way picks
  wire [NLINE-1:0] cand_map = alloc_free_map_q &
      ~({{(NLINE - 1) {1'b0}}, alloc_cand_valid_q} << alloc_cand_q);
  reg [31:0] cand_any1;
  reg [63:0] cand_idx1;
  reg [7:0] cand_any2;
  reg [31:0] cand_idx2;
  reg [1:0] cand_any3;
  reg [11:0] cand_idx3;
  reg [1:0] cand_sel;

  always @(*) begin
    for (group = 0; group < 32; group = group + 1) begin
      cand_any1[group] = |cand_map[group*4+:4];
      cand_idx1[group*2+:2] = first4(cand_map[group*4+:3]);
    end
    for (group = 0; group < 8; group = group + 1) begin
      cand_any2[group] = |cand_any1[group*4+:4];
      cand_sel = first4(cand_any1[group*4+:3]);
      cand_idx2[group*4+:4] = {cand_sel, cand_idx1[{group[2:0], cand_sel, 1'b0}+:2]};
    end
    for (group = 0; group < 2; group = group + 1) begin
      cand_any3[group] = |cand_any2[group*4+:4];
      cand_sel = first4(cand_any2[group*4+:3]);
      cand_idx3[group*6+:6] = {cand_sel, cand_idx2[{group[0], cand_sel, 2'd0}+:4]};
    end
  end

  wire              cand_any_next = |cand_any3;
  wire [LINE_W-1:0] cand_next = cand_any3[0] ? {1'b0, cand_idx3[5:0]} : {1'b1, cand_idx3[11:6]};

  // Ports allowed a line this cycle
  always @(*) begin
    for (port = 0; port < NPORT; port = port + 1) begin
      alloc_elig[port] = alloc_req[port] && alloc_cand_valid_q &&
          ((alloc_port_cnt_q[port*CNT_W+:CNT_W] < QUOTA[CNT_W-1:0]) || alloc_shared_ok_q);
    end
  end

  // Round-robin port pick
  always @(*) begin
    alloc_found = 1'b0;
    alloc_pick  = {PORT_W{1'b0}};
    for (step = 1; step <= NPORT; step = step + 1) begin
      alloc_idx = alloc_rr_q + step[PORT_W-1:0];
      if (!alloc_found && alloc_elig[alloc_idx]) begin
        alloc_found = 1'b1;
        alloc_pick  = alloc_idx;
      end
    end
  end

  assign alloc_valid = alloc_found;
  assign alloc_port  = alloc_pick;
  assign alloc_line  = alloc_cand_q;
  assign owner       = alloc_owner_q;

  // Prepare the next candidate and the pool permission one cycle ahead. Free lines minus owed
  // lines drop by at most one a cycle, so a margin of two keeps every quota covered.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_cand_valid_q <= 1'b0;
      alloc_cand_q       <= {LINE_W{1'b0}};
      alloc_shared_ok_q  <= 1'b0;
    end else begin
      alloc_cand_valid_q <= cand_any_next;
      alloc_cand_q       <= cand_next;
      alloc_shared_ok_q  <= (alloc_free_cnt_q >= alloc_reserve + {{(CNT_W - 2) {1'b0}}, 2'd2});
    end
  end

  // Form each port's count with and without a new line ahead of the late grant
  reg [NPORT*CNT_W-1:0] alloc_cnt_stay;
  reg [NPORT*CNT_W-1:0] alloc_cnt_up;

  always @(*) begin
    for (port = 0; port < NPORT; port = port + 1) begin
      alloc_cnt_stay[port*CNT_W+:CNT_W] = alloc_port_cnt_q[port*CNT_W+:CNT_W] -
          {{(CNT_W - 2) {1'b0}}, free_port_num[port*2+:2]};
      alloc_cnt_up[port*CNT_W+:CNT_W] = alloc_cnt_stay[port*CNT_W+:CNT_W] +
          {{(CNT_W - 1) {1'b0}}, 1'b1};
    end
  end

  // Update free map and counts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_free_map_q <= {NLINE{1'b1}};
      alloc_free_cnt_q <= NLINE[CNT_W-1:0];
      alloc_port_cnt_q <= {(NPORT * CNT_W) {1'b0}};
      alloc_rr_q       <= {PORT_W{1'b0}};
    end else begin
      alloc_free_map_q <= (alloc_free_map_q & ~({{(NLINE - 1) {1'b0}}, alloc_valid} << alloc_cand_q)) | free_set;
      alloc_free_cnt_q <= alloc_free_cnt_q - {{(CNT_W - 1) {1'b0}}, alloc_valid} + free_num;
      for (port = 0; port < NPORT; port = port + 1) begin
        alloc_port_cnt_q[port*CNT_W+:CNT_W] <= (alloc_valid && (alloc_pick == port[PORT_W-1:0])) ?
            alloc_cnt_up[port*CNT_W+:CNT_W] : alloc_cnt_stay[port*CNT_W+:CNT_W];
      end
      if (alloc_valid) begin
        alloc_rr_q <= alloc_pick;
      end
    end
  end

  // Record owner port
  always @(posedge clk) begin
    if (alloc_valid) begin
      alloc_owner_q[alloc_cand_q*OWNER_W+:PORT_W] <= alloc_pick;
    end
  end

endmodule
