// RAM wrapper check for one geometry

module tb_lib_ram #(
    parameter DEPTH  = 128,
    parameter WIDTH  = 128,
    parameter ADDR_W = 7,
    parameter CYCLES = 4000
) (
    input clk,
    input start,
    output reg done,
    output integer pass_count,
    output integer fail_count
);

  localparam NBYTE = WIDTH / 8;

  reg wr_en;
  reg [ADDR_W-1:0] wr_addr;
  reg [NBYTE-1:0] wr_be;
  reg [WIDTH-1:0] wr_data;
  reg rd_en;
  reg [ADDR_W-1:0] rd_addr;
  wire [WIDTH-1:0] rd_data;

  ard_ram_1r1w #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_be  (wr_be),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  // Reference memory and the read value that rd_data must show
  reg [WIDTH-1:0] model_mem[0:DEPTH-1];
  reg [WIDTH-1:0] model_rd;
  reg model_rd_known;

  function automatic [WIDTH-1:0] random_data(input integer dummy);
    integer word;
    reg [WIDTH-1:0] value;
    value = {WIDTH{1'b0}};
    for (word = 0; word < (WIDTH + 31) / 32; word = word + 1) begin
      value = (value << 32) | $urandom;
    end
    random_data = value + dummy[0];
  endfunction

  function automatic [NBYTE-1:0] random_be(input integer dummy);
    integer byte_idx;
    reg [NBYTE-1:0] value;
    for (byte_idx = 0; byte_idx < NBYTE; byte_idx = byte_idx + 1) value[byte_idx] = $urandom % 2;
    random_be = (dummy % 4 == 0) ? {NBYTE{1'b1}} : value;
  endfunction

  integer cycle_idx;
  integer byte_idx;

  initial begin
    done = 1'b0;
    pass_count = 0;
    fail_count = 0;
    wr_en = 1'b0;
    rd_en = 1'b0;
    wr_addr = {ADDR_W{1'b0}};
    rd_addr = {ADDR_W{1'b0}};
    wr_be = {NBYTE{1'b0}};
    wr_data = {WIDTH{1'b0}};
    model_rd_known = 1'b0;
    wait (start);

    // Fill every word
    for (cycle_idx = 0; cycle_idx < DEPTH; cycle_idx = cycle_idx + 1) begin
      @(negedge clk);
      wr_en = 1'b1;
      wr_addr = cycle_idx;
      wr_be = {NBYTE{1'b1}};
      wr_data = random_data(cycle_idx);
      model_mem[cycle_idx] = wr_data;
    end
    @(negedge clk);
    wr_en = 1'b0;

    // Random reads and writes, never of one address in one cycle
    for (cycle_idx = 0; cycle_idx < CYCLES; cycle_idx = cycle_idx + 1) begin
      @(negedge clk);
      if (model_rd_known) begin
        if (rd_data === model_rd) pass_count = pass_count + 1;
        else begin
          fail_count = fail_count + 1;
          if (fail_count < 10)
            $display("FAIL: RAM %0dx%0d read 0x%h expected 0x%h", DEPTH, WIDTH, rd_data, model_rd);
        end
      end
      wr_en   = ($urandom % 2) == 0;
      rd_en   = ($urandom % 3) != 0;
      wr_addr = $urandom % DEPTH;
      rd_addr = $urandom % DEPTH;
      if (wr_en && rd_en && rd_addr == wr_addr) rd_addr = rd_addr + 1'b1;
      wr_be   = random_be(cycle_idx);
      wr_data = random_data(cycle_idx);
      if (rd_en) begin
        model_rd = model_mem[rd_addr];
        model_rd_known = 1'b1;
      end
      if (wr_en) begin
        for (byte_idx = 0; byte_idx < NBYTE; byte_idx = byte_idx + 1) begin
          if (wr_be[byte_idx]) model_mem[wr_addr][byte_idx*8+:8] = wr_data[byte_idx*8+:8];
        end
      end
    end
    @(negedge clk);
    wr_en = 1'b0;
    rd_en = 1'b0;
    done  = 1'b1;
  end

endmodule
