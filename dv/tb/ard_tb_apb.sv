// APB4 master bus-functional model

module ard_tb_apb (
    input  logic        clk,
    input  logic        rst_n,
    output logic        psel,
    output logic        penable,
    output logic        pwrite,
    output logic [11:0] paddr,
    output logic [31:0] pwdata,
    output logic [ 3:0] pstrb,
    input  logic [31:0] prdata,
    input  logic        pready,
    input  logic        pslverr
);

  timeunit 1ps; timeprecision 1ps;

  import ard_tb_pkg::*;

  localparam int TIMEOUT = 64;

  initial begin
    psel = 0;
    penable = 0;
    pwrite = 0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
  end

  // Sample the slave at every rising edge; tasks act 1 ps after the edge
  logic        sampled_pready;
  logic        sampled_pslverr;
  logic [31:0] sampled_prdata;
  always @(posedge clk) begin
    sampled_pready  = pready;
    sampled_pslverr = pslverr;
    sampled_prdata  = prdata;
  end

  // Drive the setup and access phases of one transfer, from 1 ps after an edge to the edge that ends the
  // access phase, and leave PSEL high
  task automatic phases(input bit write, input logic [11:0] addr, input logic [31:0] data,
                        output logic [31:0] rdata, output bit err);
    /*verilator no_inline_task*/
    int wait_cycles = 0;
    psel = 1;
    penable = 0;
    pwrite = write;
    paddr = addr;
    pwdata = write ? data : '0;
    pstrb = write ? 4'hf : 4'h0;
    @(posedge clk);
    #1;
    penable = 1;
    do begin
      @(posedge clk);
      #1;
      wait_cycles++;
    end while (!sampled_pready && wait_cycles < TIMEOUT);
    check(sampled_pready, $sformatf("APB no PREADY at 0x%03h", addr));
    rdata = sampled_prdata;
    err = sampled_pslverr;
  endtask

  // Run one transfer; returns read data and the error flag
  task automatic transfer(input bit write, input logic [11:0] addr, input logic [31:0] data,
                          output logic [31:0] rdata, output bit err);
    /*verilator no_inline_task*/
    @(posedge clk);
    #1;
    phases(write, addr, data, rdata, err);
    psel = 0;
    penable = 0;
  endtask

  // Run up to eight transfers without PSLVERR. Transfer i waits gap[i] idle cycles before its setup phase,
  // so a gap of 0 starts it in the cycle after the access phase of the transfer before. The cycle of each
  // access phase is returned, and a read returns the register as it stood in its setup cycle.
  task automatic run_list(input int n, input bit write_list[8], input logic [11:0] addr_list[8],
                          input logic [31:0] data_list[8], input int gap[8],
                          output logic [31:0] rdata_list[8], output longint access_cycle[8]);
    /*verilator no_inline_task*/
    @(posedge clk);
    #1;
    for (int i = 0; i < n; i++) begin
      bit err;
      psel = 0;
      penable = 0;
      repeat (gap[i]) begin
        @(posedge clk);
        #1;
      end
      phases(write_list[i], addr_list[i], data_list[i], rdata_list[i], err);
      access_cycle[i] = cycle - 1;
      check(!err, $sformatf("APB %s 0x%03h PSLVERR", write_list[i] ? "write" : "read", addr_list[i]));
    end
    psel = 0;
    penable = 0;
  endtask

  task automatic write(input logic [11:0] addr, input logic [31:0] data, input bit expect_err = 0);
    /*verilator no_inline_task*/
    logic [31:0] unused;
    bit err;
    transfer(1, addr, data, unused, err);
    check(err == expect_err, $sformatf(
          "APB write 0x%03h = 0x%08h PSLVERR %0d, expected %0d", addr, data, err, expect_err));
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data, input bit expect_err = 0);
    /*verilator no_inline_task*/
    bit err;
    transfer(0, addr, '0, data, err);
    check(err == expect_err, $sformatf(
          "APB read 0x%03h PSLVERR %0d, expected %0d", addr, err, expect_err));
  endtask

  // Hold the transfer until PREADY
  a_apb_hold :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && !pready |=> psel && penable && $stable(
      {paddr, pwrite, pwdata, pstrb}
  ))
  else fail("APB transfer changed before PREADY");
  a_apb_setup :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable && $stable(
      {paddr, pwrite, pwdata, pstrb}
  ))
  else fail("APB setup phase not followed by access phase");
  a_apb_known :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable -> !$isunknown(
      {pready, pslverr}
  ))
  else fail("APB PREADY or PSLVERR unknown");

endmodule
