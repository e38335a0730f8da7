// RAM wrapper checks

module ard_lib_sva #(
    parameter ADDR_W = 7
) (
    input              clk,
    input              wr_en,
    input [ADDR_W-1:0] wr_addr,
    input              rd_en,
    input [ADDR_W-1:0] rd_addr
);

  // A read and a write of one address in one cycle is forbidden, the user bypasses it
  a_no_read_write_collision :
  assert property (@(posedge clk) !((wr_en === 1'b1) && (rd_en === 1'b1) && (wr_addr == rd_addr)))
  else $error("ard_ram_1r1w: read and write of address 0x%0h in one cycle", rd_addr);

  // Addresses are known whenever they are used
  a_wr_addr_known :
  assert property (@(posedge clk) (wr_en === 1'b1) |-> !$isunknown(wr_addr))
  else $error("ard_ram_1r1w: unknown write address");

  a_rd_addr_known :
  assert property (@(posedge clk) (rd_en === 1'b1) |-> !$isunknown(rd_addr))
  else $error("ard_ram_1r1w: unknown read address");

endmodule

bind ard_ram_1r1w ard_lib_sva #(
    .ADDR_W(ADDR_W)
) u_lib_sva (
    .clk    (clk),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .rd_en  (rd_en),
    .rd_addr(rd_addr)
);
