// Data path sanity test

module tb_dp;

  reg clk;
  reg rst_n;
  reg bnk_wr_issue_valid;
  reg [6:0] bnk_wr_issue_wbl;
  reg [63:0] bnk_wr_issue_mask;
  reg [511:0] csr_tim_act;
  reg csr_bl32;
  reg csr_ecc_en;
  wire dp_wb_rd_en;
  wire [6:0] dp_wb_rd_line;
  wire [1:0] dp_wb_rd_beat;
  reg [127:0] axi_wb_rd_data;
  wire dp_wbl_free_valid;
  wire [6:0] dp_wbl_free_line;
  wire dp_wr_valid;
  wire [127:0] dp_wr_data;
  wire [15:0] dp_wr_mask;
  reg phy_rd_beat_valid;
  reg [127:0] phy_rd_beat_data;
  reg [8:0] phy_rd_beat_tag;
  reg [1:0] phy_rd_beat_idx;
  reg phy_rd_beat_err;
  wire dp_rb_wr_valid;
  wire [6:0] dp_rb_wr_line;
  wire [1:0] dp_rb_wr_beat;
  wire [127:0] dp_rb_wr_data;
  wire dp_rb_wr_err;
  wire dp_rd_cycle;

  ard_dp u_dut (.*);

  initial begin
    clk = 0;
    forever #5 clk = ~clk;
  end

  integer cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  integer pass_count = 0;
  integer fail_count = 0;
  task automatic check(input cond, input [8*60-1:0] what);
    if (cond) pass_count++;
    else begin
      fail_count++;
      if (fail_count < 20) $display("FAIL @%0d: %0s", cycle, what);
    end
  endtask

  // Write buffer model
  reg [127:0] wb_mem[0:127][0:3];
  always @(posedge clk) if (dp_wb_rd_en) axi_wb_rd_data <= wb_mem[dp_wb_rd_line][dp_wb_rd_beat];

  // Expected write beats by cycle
  reg exp_valid[int];
  reg [127:0] exp_data[int];
  reg [15:0] exp_mask[int];
  int free_queue[$];

  always @(negedge clk) begin
    if (rst_n) begin
      if (exp_valid.exists(cycle)) begin
        check(dp_wr_valid && dp_wr_data == exp_data[cycle] && dp_wr_mask == exp_mask[cycle], "write beat");
        exp_valid.delete(cycle);
      end else begin
        check(!dp_wr_valid, "no stray write beat");
      end
      if (dp_wbl_free_valid) begin
        check(free_queue.size() > 0 && free_queue[0] == dp_wbl_free_line, "free order");
        if (free_queue.size() > 0) void'(free_queue.pop_front());
      end
    end
  end

  // Read routing expectation
  reg rd_exp_valid;
  reg [6:0] rd_exp_line;
  reg [1:0] rd_exp_beat;
  reg [127:0] rd_exp_data;
  reg rd_exp_err;
  reg rd_exp_cycle;
  always @(negedge clk) begin
    if (rst_n) begin
      check(dp_rb_wr_valid == rd_exp_valid, "return-buffer write valid");
      if (rd_exp_valid) check(dp_rb_wr_line == rd_exp_line && dp_rb_wr_beat == rd_exp_beat &&
                              dp_rb_wr_data == rd_exp_data && dp_rb_wr_err == rd_exp_err, "return-buffer fields");
      check(dp_rd_cycle == rd_exp_cycle, "read cycle pulse");
    end
  end

  task automatic run(input int wdlat, input bit bl32, input int writes, input int max_gap);
    int burst;
    int gap;
    int beat;
    int line;
    $display("tb_dp: WDLAT %0d, %0s, %0d writes", wdlat, bl32 ? "BL32" : "BL16", writes);
    csr_tim_act[29*16+:16] = wdlat;
    csr_bl32 = bl32;
    burst = bl32 ? 4 : 2;
    for (int w = 0; w < writes; w++) begin
      @(negedge clk);
      do line = $urandom % 128; while (line inside {free_queue});
      for (beat = 0; beat < 4; beat++) wb_mem[line][beat] = {$urandom, $urandom, $urandom, $urandom};
      bnk_wr_issue_valid = 1;
      bnk_wr_issue_wbl = line;
      bnk_wr_issue_mask = {$urandom, $urandom};
      if (w % 5 == 0) bnk_wr_issue_mask = '1;
      for (beat = 0; beat < burst; beat++) begin
        exp_valid[cycle + wdlat + beat] = 1;
        exp_data[cycle + wdlat + beat] = wb_mem[line][beat];
        exp_mask[cycle + wdlat + beat] = ~bnk_wr_issue_mask[beat*16+:16];
      end
      free_queue.push_back(line);
      gap = burst + ((w % 3 == 0) ? 0 : ($urandom % (max_gap + 1)));
      @(negedge clk);
      bnk_wr_issue_valid = 0;
      repeat (gap - 2) @(negedge clk);
    end
    repeat (wdlat + 8) @(negedge clk);
    check(exp_valid.size() == 0, "every beat presented");
    check(free_queue.size() == 0, "every line freed");
  endtask

  initial begin
    void'($urandom(1));
    rst_n = 0;
    bnk_wr_issue_valid = 0;
    bnk_wr_issue_wbl = 0;
    bnk_wr_issue_mask = 0;
    csr_tim_act = '0;
    csr_bl32 = 1;
    csr_ecc_en = 1;
    phy_rd_beat_valid = 0;
    phy_rd_beat_data = 0;
    phy_rd_beat_tag = 0;
    phy_rd_beat_idx = 0;
    phy_rd_beat_err = 0;
    rd_exp_valid = 0;
    rd_exp_cycle = 0;
    repeat (3) @(negedge clk);
    rst_n = 1;
    run(7, 1, 200, 0);
    run(7, 1, 200, 5);
    run(4, 0, 200, 0);
    run(4, 1, 200, 3);
    run(17, 0, 300, 0);
    run(17, 1, 200, 2);
    run(5, 0, 200, 4);

    // Reads of every tag kind
    $display("tb_dp: read routing");
    for (int r = 0; r < 2000; r++) begin
      @(negedge clk);
      phy_rd_beat_valid = $urandom % 4 != 0;
      phy_rd_beat_tag = $urandom;
      phy_rd_beat_idx = $urandom;
      phy_rd_beat_data = {$urandom, $urandom, $urandom, $urandom};
      phy_rd_beat_err = $urandom % 8 == 0;
      @(posedge clk);
      rd_exp_valid = phy_rd_beat_valid && phy_rd_beat_tag[8:7] == 0;
      rd_exp_line = phy_rd_beat_tag[6:0];
      rd_exp_beat = phy_rd_beat_idx;
      rd_exp_data = phy_rd_beat_data;
      rd_exp_err = phy_rd_beat_err;
      rd_exp_cycle = phy_rd_beat_valid && !phy_rd_beat_err;
    end
    @(negedge clk);
    phy_rd_beat_valid = 0;
    @(posedge clk);
    rd_exp_valid = 0;
    rd_exp_cycle = 0;
    repeat (3) @(negedge clk);
    $display("%0d passed, %0d failed", pass_count, fail_count);
    if (fail_count != 0) $fatal(1, "tb_dp failed");
    $finish;
  end

  // Stop a run that no longer makes progress: the cycle watchdog fails the test
  int unsigned wd_cycles = 0;
  int unsigned wd_limit = 25000;
  initial begin
    if ($value$plusargs("max_cycles=%d", wd_limit)) $display("tb_dp: cycle watchdog at %0d cycles", wd_limit);
  end
  always @(posedge clk) begin
    wd_cycles <= wd_cycles + 1;
    if (wd_cycles == wd_limit) begin
      $display("0 passed, 1 failed");
      $fatal(1, "tb_dp: cycle watchdog expired after %0d cycles", wd_limit);
    end
  end
  final $display("tb_dp: %0d cycles", wd_cycles);

endmodule
