// Wrapper library unit test

module tb_lib;

  localparam CLK_HALF = 5;

  reg clk;
  reg start;
  integer pass_count;
  integer fail_count;
  integer seed;

  initial begin
    clk = 1'b0;
    forever #CLK_HALF clk = ~clk;
  end

  task automatic check(input cond, input [8*64-1:0] what);
    if (cond) pass_count = pass_count + 1;
    else begin
      fail_count = fail_count + 1;
      $display("FAIL @%0t: %0s", $time, what);
    end
  endtask

  // Three geometries: two tile columns, two tile rows, and a flop array
  wire ram_wide_done;
  wire ram_deep_done;
  wire ram_small_done;
  integer ram_wide_pass;
  integer ram_wide_fail;
  integer ram_deep_pass;
  integer ram_deep_fail;
  integer ram_small_pass;
  integer ram_small_fail;

  tb_lib_ram #(
      .DEPTH (128),
      .WIDTH (128),
      .ADDR_W(7)
  ) u_ram_wide (
      .clk       (clk),
      .start     (start),
      .done      (ram_wide_done),
      .pass_count(ram_wide_pass),
      .fail_count(ram_wide_fail)
  );

  tb_lib_ram #(
      .DEPTH (256),
      .WIDTH (64),
      .ADDR_W(8)
  ) u_ram_deep (
      .clk       (clk),
      .start     (start),
      .done      (ram_deep_done),
      .pass_count(ram_deep_pass),
      .fail_count(ram_deep_fail)
  );

  tb_lib_ram #(
      .DEPTH (16),
      .WIDTH (32),
      .ADDR_W(4)
  ) u_ram_small (
      .clk       (clk),
      .start     (start),
      .done      (ram_small_done),
      .pass_count(ram_small_pass),
      .fail_count(ram_small_fail)
  );

  // Synchronizers
  reg sync_rst_n;
  reg [2:0] sync_in;
  wire [2:0] sync_out;
  reg rst_in_n;
  wire rst_out_n;

  ard_sync #(
      .WIDTH(3)
  ) u_sync (
      .clk     (clk),
      .rst_n   (sync_rst_n),
      .async_in(sync_in),
      .sync_out(sync_out)
  );

  ard_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_in_n),
      .rst_sync_n(rst_out_n)
  );

  reg [2:0] sync_hist[0:2];
  integer step;

  initial begin
    pass_count = 0;
    fail_count = 0;
    start = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_lib: seed %0d", seed);

    // Two-flop synchronizer: reset, then a delay of two edges
    $display("tb_lib: ard_sync");
    sync_rst_n = 1'b0;
    sync_in = 3'b111;
    repeat (2) @(negedge clk);
    check(sync_out === 3'b000, "sync held in reset");
    sync_rst_n   = 1'b1;
    sync_hist[0] = 3'b111;
    sync_hist[1] = 3'b111;
    sync_hist[2] = 3'b111;
    @(negedge clk);
    check(sync_out === 3'b000, "sync output after one edge");
    @(negedge clk);
    check(sync_out === 3'b111, "sync output after two edges");
    for (step = 0; step < 200; step = step + 1) begin
      sync_in = $urandom;
      sync_hist[2] = sync_hist[1];
      sync_hist[1] = sync_hist[0];
      sync_hist[0] = sync_in;
      @(negedge clk);
      check(sync_out === sync_hist[1], "sync output is the input two edges back");
    end
    #2;
    sync_rst_n = 1'b0;
    #1;
    check(sync_out === 3'b000, "sync clears asynchronously");
    sync_rst_n = 1'b1;

    // Reset synchronizer: asynchronous assertion, release after two edges
    $display("tb_lib: ard_rst_sync");
    rst_in_n = 1'b0;
    #1;
    check(rst_out_n === 1'b0, "reset asserted at once");
    repeat (2) @(negedge clk);
    rst_in_n = 1'b1;
    @(posedge clk);
    #1;
    check(rst_out_n === 1'b0, "reset held after the first edge");
    @(posedge clk);
    #1;
    check(rst_out_n === 1'b1, "reset released after the second edge");
    repeat (3) @(negedge clk);
    #2;
    rst_in_n = 1'b0;
    #1;
    check(rst_out_n === 1'b0, "reset asserted between edges");
    @(posedge clk);
    #1;
    rst_in_n = 1'b1;
    check(rst_out_n === 1'b0, "reset low while released input settles");
    @(posedge clk);
    #1;
    check(rst_out_n === 1'b0, "still low after one edge");
    @(posedge clk);
    #1;
    check(rst_out_n === 1'b1, "released after two edges");

    // RAM geometries in parallel
    $display("tb_lib: ard_ram_1r1w, 128x128, 256x64 and 16x32");
    start = 1'b1;
    wait (ram_wide_done && ram_deep_done && ram_small_done);
    $display("tb_lib: RAM checks 128x128 %0d/%0d, 256x64 %0d/%0d, 16x32 %0d/%0d", ram_wide_pass,
             ram_wide_fail, ram_deep_pass, ram_deep_fail, ram_small_pass, ram_small_fail);
    check(ram_wide_pass > 1000 && ram_deep_pass > 1000 && ram_small_pass > 1000,
          "RAM reads were checked");
    pass_count = pass_count + ram_wide_pass + ram_deep_pass + ram_small_pass;
    fail_count = fail_count + ram_wide_fail + ram_deep_fail + ram_small_fail;

    $display("%0d passed, %0d failed", pass_count, fail_count);
    if (fail_count != 0) $fatal(1, "tb_lib failed");
    $finish;
  end

  // Stop a run that no longer makes progress: the cycle watchdog fails the test
  int unsigned wd_cycles = 0;
  int unsigned wd_limit = 15000;
  initial begin
    if ($value$plusargs("max_cycles=%d", wd_limit)) $display("tb_lib: cycle watchdog at %0d cycles", wd_limit);
  end
  always @(posedge clk) begin
    wd_cycles <= wd_cycles + 1;
    if (wd_cycles == wd_limit) begin
      $display("0 passed, 1 failed");
      $fatal(1, "tb_lib: cycle watchdog expired after %0d cycles", wd_limit);
    end
  end
  final $display("tb_lib: %0d cycles", wd_cycles);

endmodule
