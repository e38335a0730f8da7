// Top-level testbench

module tb;

  timeunit 1ps; timeprecision 1ps;

  import ard_tb_pkg::*;

  `include "ard_defs.vh"
  `include "ard_regs.vh"

  localparam int HALF_LO = 869;
  localparam int HALF_HI = 870;
  localparam longint MB = 64'h10_0000;

  // Clock and reset
  logic clk = 0;
  logic rst_n = 1;

  // Assert reset with an edge just after time zero, so asynchronous resets act from a random start state
  initial #1 rst_n = 0;
  always begin
    #HALF_LO clk = 1;
    #HALF_HI clk = 0;
  end
  always @(posedge clk) cycle <= cycle + 1;

  // AXI ports
  wire [7:0] s_awvalid, s_awready, s_wvalid, s_wready, s_wlast, s_bvalid, s_bready;
  wire [7:0] s_arvalid, s_arready, s_rvalid, s_rready, s_rlast;
  wire [8*8-1:0] s_awid, s_awlen, s_bid, s_arid, s_arlen, s_rid;
  wire [8*33-1:0] s_awaddr, s_araddr;
  wire [8*3-1:0] s_awsize, s_arsize;
  wire [8*2-1:0] s_awburst, s_arburst, s_bresp, s_rresp;
  wire [8*128-1:0] s_wdata, s_rdata;
  wire [8*16-1:0] s_wstrb;

  // APB and interrupt
  wire psel, penable, pwrite, pready, pslverr;
  wire [11:0] paddr;
  wire [31:0] pwdata, prdata;
  wire [3:0] pstrb;
  wire irq;

  // PHY interface
  wire [1:0] phy_cmd_valid, phy_cmd_rank, phy_cmd_ap, phy_cmd_bl32;
  wire [7:0] phy_cmd_code, phy_cmd_ba;
  wire [ 3:0] phy_cmd_bg;
  wire [35:0] phy_cmd_row;
  wire [11:0] phy_cmd_col;
  wire [15:0] phy_cmd_ma, phy_cmd_op;
  wire phy_wr_valid, phy_rd_valid;
  wire [127:0] phy_wr_data, phy_rd_data;
  wire [15:0] phy_wr_mask;
  wire phy_init_start, phy_init_done, phy_freq_req, phy_freq_ack;
  wire [1:0] phy_freq_set;

  ard_ddrc u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_awvalid     (s_awvalid),
      .s_awready     (s_awready),
      .s_awid        (s_awid),
      .s_awaddr      (s_awaddr),
      .s_awlen       (s_awlen),
      .s_awsize      (s_awsize),
      .s_awburst     (s_awburst),
      .s_wvalid      (s_wvalid),
      .s_wready      (s_wready),
      .s_wdata       (s_wdata),
      .s_wstrb       (s_wstrb),
      .s_wlast       (s_wlast),
      .s_bvalid      (s_bvalid),
      .s_bready      (s_bready),
      .s_bid         (s_bid),
      .s_bresp       (s_bresp),
      .s_arvalid     (s_arvalid),
      .s_arready     (s_arready),
      .s_arid        (s_arid),
      .s_araddr      (s_araddr),
      .s_arlen       (s_arlen),
      .s_arsize      (s_arsize),
      .s_arburst     (s_arburst),
      .s_rvalid      (s_rvalid),
      .s_rready      (s_rready),
      .s_rid         (s_rid),
      .s_rdata       (s_rdata),
      .s_rresp       (s_rresp),
      .s_rlast       (s_rlast),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .paddr         (paddr),
      .pwdata        (pwdata),
      .pstrb         (pstrb),
      .prdata        (prdata),
      .pready        (pready),
      .pslverr       (pslverr),
      .irq           (irq),
      .phy_cmd_valid (phy_cmd_valid),
      .phy_cmd_code  (phy_cmd_code),
      .phy_cmd_rank  (phy_cmd_rank),
      .phy_cmd_bg    (phy_cmd_bg),
      .phy_cmd_ba    (phy_cmd_ba),
      .phy_cmd_row   (phy_cmd_row),
      .phy_cmd_col   (phy_cmd_col),
      .phy_cmd_ap    (phy_cmd_ap),
      .phy_cmd_bl32  (phy_cmd_bl32),
      .phy_cmd_ma    (phy_cmd_ma),
      .phy_cmd_op    (phy_cmd_op),
      .phy_wr_valid  (phy_wr_valid),
      .phy_wr_data   (phy_wr_data),
      .phy_wr_mask   (phy_wr_mask),
      .phy_rd_valid  (phy_rd_valid),
      .phy_rd_data   (phy_rd_data),
      .phy_init_start(phy_init_start),
      .phy_init_done (phy_init_done),
      .phy_freq_req  (phy_freq_req),
      .phy_freq_set  (phy_freq_set),
      .phy_freq_ack  (phy_freq_ack)
  );

  // AXI masters, one per port
  for (genvar p = 0; p < NPORT; p++) begin : g_master
    ard_tb_axi_master #(
        .PORT(p)
    ) u_master (
        .clk    (clk),
        .rst_n  (rst_n),
        .awvalid(s_awvalid[p]),
        .awready(s_awready[p]),
        .awid   (s_awid[p*8+:8]),
        .awaddr (s_awaddr[p*33+:33]),
        .awlen  (s_awlen[p*8+:8]),
        .awsize (s_awsize[p*3+:3]),
        .awburst(s_awburst[p*2+:2]),
        .wvalid (s_wvalid[p]),
        .wready (s_wready[p]),
        .wdata  (s_wdata[p*128+:128]),
        .wstrb  (s_wstrb[p*16+:16]),
        .wlast  (s_wlast[p]),
        .bvalid (s_bvalid[p]),
        .bready (s_bready[p]),
        .bid    (s_bid[p*8+:8]),
        .bresp  (s_bresp[p*2+:2]),
        .arvalid(s_arvalid[p]),
        .arready(s_arready[p]),
        .arid   (s_arid[p*8+:8]),
        .araddr (s_araddr[p*33+:33]),
        .arlen  (s_arlen[p*8+:8]),
        .arsize (s_arsize[p*3+:3]),
        .arburst(s_arburst[p*2+:2]),
        .rvalid (s_rvalid[p]),
        .rready (s_rready[p]),
        .rid    (s_rid[p*8+:8]),
        .rdata  (s_rdata[p*128+:128]),
        .rresp  (s_rresp[p*2+:2]),
        .rlast  (s_rlast[p])
    );
  end

  ard_tb_apb u_apb (
      .clk    (clk),
      .rst_n  (rst_n),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr)
  );

  ard_tb_dram u_dram (
      .clk           (clk),
      .rst_n         (rst_n),
      .phy_cmd_valid (phy_cmd_valid),
      .phy_cmd_code  (phy_cmd_code),
      .phy_cmd_rank  (phy_cmd_rank),
      .phy_cmd_bg    (phy_cmd_bg),
      .phy_cmd_ba    (phy_cmd_ba),
      .phy_cmd_row   (phy_cmd_row),
      .phy_cmd_col   (phy_cmd_col),
      .phy_cmd_ap    (phy_cmd_ap),
      .phy_cmd_bl32  (phy_cmd_bl32),
      .phy_cmd_ma    (phy_cmd_ma),
      .phy_cmd_op    (phy_cmd_op),
      .phy_wr_valid  (phy_wr_valid),
      .phy_wr_data   (phy_wr_data),
      .phy_wr_mask   (phy_wr_mask),
      .phy_rd_valid  (phy_rd_valid),
      .phy_rd_data   (phy_rd_data),
      .phy_init_start(phy_init_start),
      .phy_init_done (phy_init_done),
      .phy_freq_req  (phy_freq_req),
      .phy_freq_set  (phy_freq_set),
      .phy_freq_ack  (phy_freq_ack)
  );

  // Run settings
  string test_name;
  int seed;
  longint max_cycles;
  int cfg_org;
  int cfg_map;
  int cfg_row_bits;
  int cfg_page;
  bit cfg_two_ranks;
  bit cfg_bl32;
  bit cfg_ecc;
  bit cfg_ref_pb;
  int cfg_ref_limit;
  longint capacity;
  longint data_limit;
  bit finished;
  bit traffic_stop;
  int tset[ARD_NSET][ARD_TIM_N];

  // Load the test plan's timing sets (575, 400 and 200 MHz) in field order
  function automatic void load_timing_table();
    int t575[30] = '{
        11,
        11,
        13,
        25,
        35,
        3,
        3,
        12,
        4,
        2,
        6,
        4,
        12,
        20,
        5,
        16,
        2,
        2,
        162,
        81,
        52,
        2244,
        280,
        5,
        166,
        9,
        6,
        9,
        17,
        7
    };
    int t400[30] = '{
        8,
        8,
        9,
        17,
        24,
        2,
        2,
        8,
        4,
        2,
        4,
        3,
        10,
        14,
        3,
        16,
        2,
        2,
        112,
        56,
        36,
        1561,
        195,
        3,
        115,
        6,
        4,
        6,
        13,
        5
    };
    int t200[30] = '{
        4,
        4,
        5,
        9,
        12,
        1,
        1,
        4,
        4,
        2,
        2,
        2,
        7,
        7,
        2,
        16,
        2,
        2,
        56,
        28,
        18,
        780,
        97,
        2,
        58,
        3,
        2,
        3,
        9,
        4
    };
    for (int f = 0; f < ARD_TIM_N; f++) begin
      tset[0][f] = (f < 30) ? t575[f] : 0;
      tset[1][f] = (f < 30) ? t400[f] : 0;
      tset[2][f] = (f < 30) ? t200[f] : 0;
    end
  endfunction

  // Check that no port is ready while the controller is in reset; skip the first edge, where the reset itself may
  // only take effect
  always @(posedge clk) begin
    if (!rst_n && cycle > 1) begin
      if ((s_awready | s_wready | s_arready) !== 8'h00)
        fail($sformatf("AXI ready while in reset: aw %b w %b ar %b", s_awready, s_wready, s_arready
             ));
      if (pready !== 1'b0) fail("PREADY while in reset");
    end
  end

  // Check control outputs are known after reset (+x_check, +x_check_cycles=N, default 16)
  // The count starts at the first rising clock edge with reset released, so a flop that reset leaves
  // unknown shows here even if no test looks at that output for a long time.
  bit x_check;
  int x_check_cycles;
  int x_check_count;
  initial begin
    x_check = $test$plusargs("x_check");
    if (!$value$plusargs("x_check_cycles=%d", x_check_cycles)) x_check_cycles = 16;
  end
  always @(posedge clk) begin
    if (!rst_n) x_check_count <= 0;
    else if (x_check_count <= x_check_cycles) x_check_count <= x_check_count + 1;
    if (x_check && rst_n && x_check_count == x_check_cycles) begin
      automatic logic [47:0] control = {
        s_awready, s_wready, s_bvalid, s_arready, s_rvalid, pready, pslverr, irq,
        phy_cmd_valid, phy_wr_valid, phy_init_start, phy_freq_req
      };
      if ($isunknown(control)) begin
        fail("control output unknown after reset");
        $error("%0d cycles after reset: aw ready %b, w ready %b, b valid %b, ar ready %b, r valid %b, pready %b, pslverr %b, irq %b, cmd valid %b, wr valid %b, init start %b, freq req %b",
               x_check_cycles, s_awready, s_wready, s_bvalid, s_arready, s_rvalid, pready,
               pslverr, irq, phy_cmd_valid, phy_wr_valid, phy_init_start, phy_freq_req);
      end else begin
        pass();
        $display("cycle %0d: control outputs known %0d cycles after reset", cycle, x_check_cycles);
      end
    end
  end

  // Measure data-bus utilization over a window
  bit util_on;
  longint util_cycles;
  longint util_busy;
  always @(posedge clk) begin
    if (util_on) begin
      util_cycles++;
      if (phy_wr_valid || phy_rd_valid) util_busy++;
    end
  end

  // Stop a run that spends its cycle budget
  always @(posedge clk) begin
    if (cycle == max_cycles && !finished) begin
      fail($sformatf("watchdog: cycle budget of %0d spent", max_cycles));
      finish_test();
    end
  end

  // Report progress every 20000 cycles
  always @(posedge clk) begin
    if (cycle % 20000 == 0 && cycle > 0) begin
      automatic int rd = 0;
      automatic int wr = 0;
      for (int p = 0; p < NPORT; p++) begin
        rd += reads_done[p];
        wr += writes_done[p];
      end
      $display("cycle %0d: %0d reads and %0d writes done, %0d checks failed", cycle, rd, wr,
               checks_failed);
    end
  end

  // Print read latency per port: maximum, mean and the 8-cycle histogram bins in use
  function automatic void print_latency();
    for (int p = 0; p < NPORT; p++) begin
      string text = "";
      if (lat_count[p] == 0) continue;
      for (int b = 0; b < 32; b++)
      if (lat_hist[p][b] != 0)
        text = {text, $sformatf(" %0d-%0d:%0d", b * 8, b * 8 + 7, lat_hist[p][b])};
      $display("port %0d read latency max %0d mean %0d cycles, histogram%s", p, lat_max[p],
               lat_sum[p] / lat_count[p], text);
    end
  endfunction

  task automatic finish_test();
    /*verilator no_inline_task*/
    int rd = 0;
    int wr = 0;
    if (finished) return;
    finished = 1;
    check(u_dram.violations == 0, $sformatf("%0d device-model violations", u_dram.violations));
    for (int p = 0; p < NPORT; p++) begin
      check(outstanding[p] == 0 && cmdq[p].size() == 0, $sformatf(
            "port %0d ends with %0d transactions unanswered and %0d not issued",
            p,
            outstanding[p],
            cmdq[p].size()
            ));
      rd += reads_done[p];
      wr += writes_done[p];
    end
    $display(
        "%s: %0d reads, %0d writes; device saw %0d ACT, %0d RD, %0d WR, %0d MWR, %0d PRE, %0d PREA, %0d REFab, %0d REFpb",
        test_name, rd, wr, u_dram.n_cmd[ARD_CMD_ACT], u_dram.n_cmd[ARD_CMD_RD],
        u_dram.n_cmd[ARD_CMD_WR], u_dram.n_cmd[ARD_CMD_MWR], u_dram.n_cmd[ARD_CMD_PRE],
        u_dram.n_cmd[ARD_CMD_PREA], u_dram.n_cmd[ARD_CMD_REFAB], u_dram.n_cmd[ARD_CMD_REFPB]);
    print_latency();
    $display("%0d passed, %0d failed", checks_passed, checks_failed);
    if (checks_failed != 0) $fatal(1, "%s failed", test_name);
    $finish;
  endtask

  function automatic void figure(input string name, input real value, input string unit,
                                 input string op, input real target);
    bit ok;
    ok = (op == ">=") ? (value >= target) : (value <= target);
    $display("FIGURE %s %s %0.1f %s target %s %0.1f", test_name, name, value, unit, op, target);
    check(ok, $sformatf("%s %0.1f %s misses its target %s %0.1f", name, value, unit, op, target));
  endfunction

  // Register access
  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data,
                           input bit expect_err = 0);
    /*verilator no_inline_task*/
    u_apb.write(addr, data, expect_err);
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data,
                          input bit expect_err = 0);
    /*verilator no_inline_task*/
    u_apb.read(addr, data, expect_err);
  endtask

  // Pulse reset for a number of cycles
  task automatic apply_reset(input int cycles);
    /*verilator no_inline_task*/
    @(negedge clk);
    rst_n = 0;
    ard_tb_ref_model::reset();
    repeat (cycles) @(negedge clk);
    rst_n = 1;
  endtask

  task automatic set_default_config();
    /*verilator no_inline_task*/
    cfg_org = ARD_ORG_BG;
    cfg_two_ranks = 0;
    cfg_map = ARD_MAP_INTLV;
    cfg_bl32 = 1;
    cfg_ecc = 0;
    cfg_row_bits = 16;
    cfg_ref_pb = 0;
    cfg_ref_limit = 8;
    cfg_page = ARD_PAGE_OPEN;
  endtask

  // Program timing sets, configuration, MRW table and QoS
  task automatic program_controller();
    /*verilator no_inline_task*/
    logic [31:0] word;
    longint banks;

    for (int s = 0; s < ARD_NSET; s++)
      for (int f = 0; f < 30; f++) begin
        apb_write(ARD_REG_TSET_BASE + s * ARD_REG_TSET_STRIDE + f * 4, tset[s][f]);
        u_dram.set_timing(s, f, tset[s][f]);
      end

    word = 0;
    word[1:0] = cfg_org[1:0];
    word[ARD_CFG_TWO_RANKS] = cfg_two_ranks;
    word[5:4] = cfg_map[1:0];
    word[ARD_CFG_BL32] = cfg_bl32;
    word[ARD_CFG_ECC_EN] = cfg_ecc;
    word[12:8] = cfg_row_bits[4:0];
    word[ARD_CFG_REF_PER_BANK] = cfg_ref_pb;
    apb_write(ARD_REG_CFG, word);
    u_dram.configure(cfg_org, cfg_two_ranks, cfg_ref_pb);
    banks = (cfg_org == ARD_ORG_8B) ? 8 : 16;
    capacity = (longint'(1) << cfg_row_bits) * banks * 2048 * (cfg_two_ranks ? 2 : 1);
    data_limit = cfg_ecc ? capacity / 8 * 7 : capacity;
    if (cfg_ecc) apb_write(ARD_REG_ECC_BASE, 32'(data_limit >> 6));
    apb_write(ARD_REG_PAGE, {16'd64, 14'd0, cfg_page[1:0]});
    apb_write(ARD_REG_REF, (32'd1 << ARD_REF_EN) | cfg_ref_limit);

    // Write mode registers 1 and 2 on every rank, then read mode register 5 of rank 0
    apb_write(ARD_REG_MRW_BASE + 0, {8'd12, 8'h24, 8'd1, 6'd0, cfg_two_ranks ? 2'b11 : 2'b01});
    apb_write(ARD_REG_MRW_BASE + 4, {8'd12, 8'h3c, 8'd2, 6'd0, cfg_two_ranks ? 2'b11 : 2'b01});
    apb_write(ARD_REG_MRW_BASE + 8, {8'd12, 8'h00, 8'd5, 5'd0, 1'b1, 2'b01});
    apb_write(ARD_REG_SEQ, 32'd3);

    // Make port 0 real-time and port 1 low-latency
    for (int p = 0; p < NPORT; p++) begin
      apb_write(ARD_REG_QOS_BASE + p * ARD_REG_QOS_STRIDE + ARD_QOS_CFG,
                (p == 0) ? 2 : (p == 1) ? 1 : 0);
      apb_write(ARD_REG_QOS_BASE + p * ARD_REG_QOS_STRIDE + ARD_QOS_DEADLINE, 32'd400);
      apb_write(ARD_REG_QOS_BASE + p * ARD_REG_QOS_STRIDE + ARD_QOS_TOKEN, 32'd0);
    end
  endtask

  // Start initialization and wait for the controller to run
  task automatic start_controller();
    /*verilator no_inline_task*/
    logic [31:0] status;
    logic [31:0] mrr;
    int polls = 0;
    apb_write(ARD_REG_CTRL, 32'd1 << ARD_CTRL_INIT_START);
    do begin
      apb_read(ARD_REG_STATUS, status);
      polls++;
    end while (!status[ARD_STATUS_RUNNING] && polls < 2000);
    check(status[ARD_STATUS_RUNNING], "STATUS.RUNNING after initialization");
    u_dram.running_seen();
    $display("cycle %0d: controller running", cycle);

    // Check the mode-register table reached the device
    check(u_dram.mr[0][1] == 8'h24 && u_dram.mr[0][2] == 8'h3c, "MRW table written to rank 0");
    if (cfg_two_ranks)
      check(u_dram.mr[1][1] == 8'h24 && u_dram.mr[1][2] == 8'h3c, "MRW table written to rank 1");
    apb_read(ARD_REG_MRR_DATA, mrr);
    check(mrr[ARD_MRR_VALID] && mrr[7:0] == (8'd5 ^ 8'ha5), $sformatf("MRR_DATA 0x%0h", mrr));
  endtask

  task automatic bring_up();
    /*verilator no_inline_task*/
    apply_reset(20);
    repeat (5) @(posedge clk);
    program_controller();
    start_controller();
  endtask

  // Post a command to a port, waiting while its queue is full
  task automatic post(input int p, input cmd_t c);
    /*verilator no_inline_task*/
    while (cmdq[p].size() >= 8) @(posedge clk);
    cmdq[p].push_back(c);
  endtask

  task automatic post_write(input int p, input longint addr, input int len, input int size,
                            input int burst, input int id, input int resp = 0,
                            input int strb_pct = 100);
    post(p, make_cmd(1, addr, len, size, burst, id, resp, strb_pct));
  endtask

  task automatic post_read(input int p, input longint addr, input int len, input int size,
                           input int burst, input int id, input int resp = 0);
    post(p, make_cmd(0, addr, len, size, burst, id, resp, 100));
  endtask

  // Wait until every port has all its responses
  task automatic wait_idle(input int budget, input string what);
    /*verilator no_inline_task*/
    int n = 0;
    bit busy = 1;
    while (busy && n < budget) begin
      busy = 0;
      for (int p = 0; p < NPORT; p++) if (cmdq[p].size() != 0 || outstanding[p] != 0) busy = 1;
      if (busy) begin
        @(posedge clk);
        n++;
      end
    end
    check(!busy, $sformatf("all responses of %s arrived within %0d cycles", what, budget));
  endtask

  // Build a random legal burst inside a region
  function automatic cmd_t rand_cmd(input bit wr, input longint lo, input longint span,
                                    input int ids);
    cmd_t c;
    int   kind = $urandom_range(99);
    c.wr = wr;
    c.resp = 0;
    c.id = $urandom_range(ids - 1);
    c.strb_pct = ($urandom_range(1) == 0) ? 100 : $urandom_range(20, 95);
    c.size = ($urandom_range(2) == 0) ? 4 : $urandom_range(4);
    if (kind < 20) begin
      c.burst = ARD_AXI_WRAP;
      c.len   = (2 << $urandom_range(3)) - 1;
    end else begin
      c.burst = ARD_AXI_INCR;
      c.len = (kind < 70) ?
          $urandom_range(3) : (kind < 95) ? $urandom_range(15) : $urandom_range(63);
    end
    c.addr = lo + ($urandom() % span);
    if (c.burst == ARD_AXI_WRAP) c.addr = c.addr & ~((longint'(1) << c.size) - 1);

    // Keep INCR bursts inside their 4 KB page
    if (c.burst == ARD_AXI_INCR) begin
      longint last = (c.addr & ~((longint'(1) << c.size) - 1)) + (longint'(c.len + 1) << c.size) - 1;
      if ((last >> 12) != (c.addr >> 12))
        c.addr = ((c.addr >> 12) << 12) + 4096 - (longint'(c.len + 1) << c.size);
    end
    return c;
  endfunction

  // Random mixed traffic on one port over a shared and a private region
  task automatic random_traffic(input int p, input int count, input longint shared_lo,
                                input longint private_lo);
    /*verilator no_inline_task*/
    for (int i = 0; i < count; i++) begin
      bit wr = $urandom_range(1);
      bit in_shared = ($urandom_range(3) == 0);
      post(p, rand_cmd(wr, in_shared ? shared_lo : private_lo, in_shared ? 64'h4000 : 64'h2_0000, 4
           ));
    end
  endtask

  function automatic void set_all_knobs(input int aw, input int w, input int ar, input int bpct,
                                        input int rpct, input int max_out);
    for (int p = 0; p < NPORT; p++) set_knobs(p, aw, w, ar, bpct, rpct, max_out);
  endfunction

  function automatic void random_knobs();
    for (int p = 0; p < NPORT; p++)
    set_knobs(p, $urandom_range(3), $urandom_range(3), $urandom_range(3), $urandom_range(40, 100),
              $urandom_range(40, 100), $urandom_range(2, 12));
  endfunction

  //------------------------------------------------------------------
  // Tests
  //------------------------------------------------------------------

  task automatic test_smoke();
    /*verilator no_inline_task*/
    logic [31:0] value;
    bring_up();

    // Check identification, an undefined address and a static write while running
    apb_read(ARD_REG_ID, value);
    check(value == ARD_ID_VALUE, $sformatf("ID 0x%08h", value));
    apb_read(ARD_REG_VERSION, value);
    check(value == ARD_VERSION_VALUE, $sformatf("VERSION 0x%08h", value));
    apb_read(12'h0f0, value, 1);
    apb_write(ARD_REG_CFG, ARD_CFG_RESET, 1);

    // Write full lines, then read them back
    $display("cycle %0d: full-line writes and reads", cycle);
    for (int i = 0; i < 8; i++) post_write(i, 64'h1000 + i * 64, 3, 4, ARD_AXI_INCR, i);
    wait_idle(5000, "full-line writes");
    for (int i = 0; i < 8; i++) post_read((i + 1) % 8, 64'h1000 + i * 64, 3, 4, ARD_AXI_INCR, i);
    wait_idle(5000, "full-line reads");

    // Narrow, unaligned and wrapping bursts
    $display("cycle %0d: narrow, unaligned and wrapping bursts", cycle);
    post_write(2, 64'h2003, 5, 0, ARD_AXI_INCR, 1, 0, 70);
    post_write(3, 64'h2105, 2, 2, ARD_AXI_INCR, 2);
    post_write(4, 64'h2230, 7, 3, ARD_AXI_WRAP, 3, 0, 60);
    post_write(5, 64'h2340, 15, 4, ARD_AXI_WRAP, 4);
    wait_idle(5000, "narrow writes");
    post_read(6, 64'h2000, 3, 4, ARD_AXI_INCR, 0);
    post_read(6, 64'h2100, 1, 4, ARD_AXI_INCR, 0);
    post_read(7, 64'h2220, 3, 4, ARD_AXI_WRAP, 2);
    post_read(7, 64'h2300, 15, 4, ARD_AXI_INCR, 3);
    post_read(0, 64'h2001, 9, 1, ARD_AXI_INCR, 7);
    wait_idle(5000, "narrow reads");
  endtask

  task automatic test_rand_all(input int per_port, input bit fresh);
    /*verilator no_inline_task*/
    if (fresh) bring_up();
    random_knobs();
    $display("cycle %0d: %0d random transactions per port", cycle, per_port);
    for (int p = 0; p < NPORT; p++) begin
      automatic int pp = p;
      fork
        random_traffic(pp, per_port, 64'h40_0000, 64'h100_0000 + pp * 64'h40_0000);
      join_none
    end
    wait fork;
    wait_idle(200000, "random traffic");
  endtask

  task automatic test_err_resp();
    /*verilator no_inline_task*/
    bring_up();
    set_all_knobs(1, 1, 1, 80, 80, 6);
    $display("cycle %0d: FIXED bursts and accesses beyond capacity 0x%0h", cycle, data_limit);
    post_write(0, 64'h3000, 3, 4, ARD_AXI_FIXED, 1, ARD_RESP_SLVERR);
    post_read(0, 64'h3000, 3, 4, ARD_AXI_FIXED, 1, ARD_RESP_SLVERR);
    post_write(1, data_limit + 64'h100, 7, 4, ARD_AXI_INCR, 2, ARD_RESP_DECERR);
    post_read(1, data_limit + 64'h100, 7, 4, ARD_AXI_INCR, 2, ARD_RESP_DECERR);
    post_write(2, 64'h1_ffff_f000, 0, 2, ARD_AXI_INCR, 3, ARD_RESP_DECERR);
    post_read(2, 64'h1_ffff_f000, 0, 2, ARD_AXI_INCR, 3, ARD_RESP_DECERR);

    // Mix good accesses around the failing ones on the same IDs
    post_write(0, 64'h3000, 3, 4, ARD_AXI_INCR, 1);
    post_write(1, 64'h3040, 3, 4, ARD_AXI_INCR, 2);
    post_write(1, data_limit - 64, 3, 4, ARD_AXI_INCR, 2);
    wait_idle(20000, "error responses");
    post_read(3, 64'h3000, 7, 4, ARD_AXI_INCR, 0);
    post_read(3, data_limit - 64, 3, 4, ARD_AXI_INCR, 0);
    post_read(0, 64'h3000, 3, 4, ARD_AXI_FIXED, 1, ARD_RESP_SLVERR);
    post_read(0, 64'h3000, 3, 4, ARD_AXI_INCR, 1);
    wait_idle(20000, "reads after errors");
  endtask

  task automatic test_same_id_ranks();
    /*verilator no_inline_task*/
    longint rank1;
    int seen0;
    int seen1;
    int inversions;
    cfg_two_ranks = 1;
    bring_up();
    rank1 = capacity / 2;
    $display("cycle %0d: rank 1 starts at 0x%0h", cycle, rank1);

    // Write the lines, so every read has known data
    for (int k = 0; k < 16; k++) begin
      post_write(2, 64'h8000 + k * MB, 3, 4, ARD_AXI_INCR, 1);
      post_write(2, rank1 + 64'h8000 + k * 64, 3, 4, ARD_AXI_INCR, 1);
    end
    wait_idle(20000, "preload");

    // Alternate row-missing reads on rank 0 with row-hit reads on rank 1, all with one ID
    u_dram.rd_rank_log.delete();
    for (int k = 0; k < 16; k++) begin
      post_read(0, 64'h8000 + ((k + 1) % 16) * MB, 3, 4, ARD_AXI_INCR, 5);
      post_read(0, rank1 + 64'h8000 + k * 64, 3, 4, ARD_AXI_INCR, 5);
    end
    wait_idle(20000, "same-ID reads");

    // Count points where rank 1 got ahead of rank 0 at the device
    seen0 = 0;
    seen1 = 0;
    inversions = 0;
    foreach (u_dram.rd_rank_log[i]) begin
      if (u_dram.rd_rank_log[i] == 0) seen0++;
      else seen1++;
      if (seen1 > seen0) inversions++;
    end
    figure("dram_order_inversions", inversions, "count", ">=", 1);
  endtask

  task automatic test_reset_mid();
    /*verilator no_inline_task*/
    bring_up();
    random_knobs();
    $display("cycle %0d: traffic before reset", cycle);
    for (int p = 0; p < NPORT; p++) begin
      automatic int pp = p;
      fork
        random_traffic(pp, 1000, 64'h40_0000, 64'h100_0000 + pp * 64'h40_0000);
      join_none
    end
    repeat (1500) @(posedge clk);

    // Reset in mid-traffic
    $display("cycle %0d: reset asserted with traffic in flight", cycle);
    disable fork;
    @(negedge clk);
    rst_n = 0;
    for (int p = 0; p < NPORT; p++) cmdq[p].delete();
    ard_tb_ref_model::reset();
    repeat (40) @(negedge clk);
    set_all_knobs(0, 0, 0, 100, 100, 8);

    // Post accesses so they are presented in the first cycle after reset
    rst_n = 1;
    post_write(0, 64'h5000, 3, 4, ARD_AXI_INCR, 1);
    post_write(1, 64'h5043, 4, 2, ARD_AXI_INCR, 1, 0, 70);
    post_read(2, 64'h9000, 3, 4, ARD_AXI_INCR, 2);
    $display("cycle %0d: reset released, accesses presented", cycle);

    // Program a continuous map with 32-byte bursts before initialization
    repeat (5) @(posedge clk);
    cfg_map  = ARD_MAP_CONT;
    cfg_bl32 = 0;
    program_controller();
    start_controller();
    wait_idle(20000, "accesses from the first cycle after reset");
    post_read(3, 64'h5000, 7, 4, ARD_AXI_INCR, 0);
    wait_idle(20000, "read back");

    // Run traffic under the new configuration
    random_knobs();
    for (int p = 0; p < NPORT; p++) begin
      automatic int pp = p;
      fork
        random_traffic(pp, 150, 64'h40_0000, 64'h100_0000 + pp * 64'h40_0000);
      join_none
    end
    wait fork;
    wait_idle(100000, "traffic after reset");
  endtask

  task automatic test_partial_then_read();
    /*verilator no_inline_task*/
    if ($test$plusargs("ecc")) cfg_ecc = 1;
    bring_up();
    for (int i = 0; i < 8; i++) begin
      longint a = 64'h6000 + i * 64'h1040;
      $display("cycle %0d: partial write then read of line 0x%0h", cycle, a);
      if (i % 2 == 0) post_write(0, a, 3, 4, ARD_AXI_INCR, 1, 0, 40);
      else post_write(0, a + 8 * i, 0, $urandom_range(3), ARD_AXI_INCR, 1);
      post_read(1, a, 3, 4, ARD_AXI_INCR, 1);
      post_read(0, a, 3, 4, ARD_AXI_INCR, 2);
      wait_idle(5000, "partial write and read");
      repeat (50) @(posedge clk);
    end
  endtask

  task automatic test_phy_fault(input bit drop);
    /*verilator no_inline_task*/
    logic [31:0] value;
    int errors = 0;
    bring_up();
    apb_write(ARD_REG_INT_ENABLE, 32'd1 << ARD_INT_PHY_FAULT);

    // Preload, then read under fault
    for (int i = 0; i < 32; i++) post_write(i % 4, 64'h7000 + i * 64, 3, 4, ARD_AXI_INCR, i % 4);
    wait_idle(20000, "preload");
    for (int p = 0; p < 4; p++) allow_slverr[p] = 1;
    for (int i = 0; i < 64; i++) begin
      post_read(i % 4, 64'h7000 + (i % 32) * 64, 3, 4, ARD_AXI_INCR, i % 3);
      if (i == 24) begin
        if (drop) u_dram.inject_drop();
        else u_dram.inject_stray();
        $display("cycle %0d: PHY fault requested", cycle);
      end
    end
    wait_idle(50000, "reads under PHY fault");
    for (int p = 0; p < 4; p++) begin
      errors += slverr_beats[p];
      allow_slverr[p] = 0;
    end
    check(drop ? u_dram.drop_done : u_dram.stray_done, "PHY fault injected");
    figure("slverr_beats", errors, "beats", ">=", 1);

    // Check the fault is reported, then clear it
    apb_read(ARD_REG_STATUS, value);
    check(value[ARD_STATUS_PHY_FAULT], "STATUS.PHY_FAULT set");
    apb_read(ARD_REG_INT_STATUS, value);
    check(value[ARD_INT_PHY_FAULT], "INT_STATUS.PHY_FAULT set");
    check(irq === 1'b1, "irq raised");
    apb_write(ARD_REG_INT_STATUS, 32'd1 << ARD_INT_PHY_FAULT);
    repeat (4) @(posedge clk);
    check(irq === 1'b0, "irq cleared");

    // Run checked traffic after the fault
    $display("cycle %0d: traffic after the fault", cycle);
    for (int i = 0; i < 32; i++) post_read(i % 4, 64'h7000 + i * 64, 3, 4, ARD_AXI_INCR, i % 4);
    for (int p = 0; p < NPORT; p++) begin
      automatic int pp = p;
      fork
        random_traffic(pp, 60, 64'h40_0000, 64'h100_0000 + pp * 64'h40_0000);
      join_none
    end
    wait fork;
    wait_idle(50000, "traffic after the fault");
  endtask

  task automatic test_lat_idle();
    /*verilator no_inline_task*/
    int worst = -1;
    int samples = 0;
    bring_up();
    for (int i = 0; i < 8; i++) begin
      longint a = 64'h10_0000 + i * 64'h2_0040;
      int acts;
      post_read(0, a, 3, 4, ARD_AXI_INCR, 1);
      wait_idle(2000, "row-opening read");
      repeat (40) @(posedge clk);
      acts = u_dram.n_cmd[ARD_CMD_ACT];
      post_read(0, a + 1024, 3, 4, ARD_AXI_INCR, 1);
      wait_idle(2000, "page-hit read");
      if (u_dram.n_cmd[ARD_CMD_ACT] == acts) begin
        samples++;
        if (lat_last[0] - tset[0][ARD_T_RDLAT] > worst) worst = lat_last[0] - tset[0][ARD_T_RDLAT];
        $display("cycle %0d: page-hit read latency %0d cycles", cycle, lat_last[0]);
      end else begin
        $display("cycle %0d: sample %0d not a page hit, discarded", cycle, i);
      end
      repeat (40) @(posedge clk);
    end
    check(samples > 0, "at least one page-hit sample");
    figure("read_latency_beyond_rdlat", worst, "cycles", "<=", 12);
  endtask

  task automatic test_util(input bit sequential);
    /*verilator no_inline_task*/
    traffic_stop = 0;
    cfg_ref_pb   = 1;
    bring_up();
    set_all_knobs(0, 0, 0, 100, 100, 16);
    for (int p = 0; p < (sequential ? 4 : NPORT); p++) begin
      automatic int pp = p;
      fork
        begin
          longint k = 0;
          while (!traffic_stop) begin
            if (sequential)
              post_read(pp, 64'h20_0000 + (k * 4 + pp) * 64, 3, 4, ARD_AXI_INCR, k % 16);
            else if ($urandom_range(2) == 0)
              post_write(pp, 64'h400_0000 + ($urandom_range(32'h3f_ffff) << 6), 3, 4, ARD_AXI_INCR,
                         k % 16);
            else
              post_read(pp, 64'h400_0000 + ($urandom_range(32'h3f_ffff) << 6), 3, 4, ARD_AXI_INCR,
                        k % 16);
            k++;
          end
        end
      join_none
    end

    // Measure over a window after warm-up, refresh included
    repeat (3000) @(posedge clk);
    util_busy = 0;
    util_cycles = 0;
    util_on = 1;
    $display("cycle %0d: utilization window opens", cycle);
    repeat (25000) @(posedge clk);
    util_on = 0;
    traffic_stop = 1;
    wait fork;
    wait_idle(50000, "utilization traffic");
    $display("cycle %0d: window of %0d cycles, %0d with data", cycle, util_cycles, util_busy);
    figure("bus_utilization", 100.0 * util_busy / util_cycles, "%", ">=", sequential ? 85 : 60);
  endtask

  task automatic test_freq_switch();
    /*verilator no_inline_task*/
    logic [31:0] status;
    int targets[3] = '{1, 2, 0};
    bring_up();
    random_knobs();
    for (int p = 0; p < NPORT; p++) begin
      automatic int pp = p;
      fork
        random_traffic(pp, 300, 64'h40_0000, 64'h100_0000 + pp * 64'h40_0000);
      join_none
    end

    // Switch through the three operating points under traffic
    foreach (targets[i]) begin
      int polls = 0;
      repeat (1500) @(posedge clk);
      $display("cycle %0d: frequency switch to set %0d", cycle, targets[i]);
      apb_write(ARD_REG_CTRL,
                (32'd1 << ARD_CTRL_FREQ_START) | (targets[i] << ARD_CTRL_FREQ_TARGET_LSB));
      do begin
        apb_read(ARD_REG_STATUS, status);
        polls++;
      end while ((status[ARD_STATUS_FREQ_BUSY] || status[5:4] != targets[i]) && polls < 5000);
      check(!status[ARD_STATUS_FREQ_BUSY] && status[5:4] == targets[i], $sformatf(
            "STATUS after the switch to set %0d: 0x%08h", targets[i], status));
      check(u_dram.active_set == targets[i], $sformatf(
            "device model runs set %0d after the switch to set %0d", u_dram.active_set, targets[i]
            ));
      check(status[ARD_STATUS_RUNNING], "STATUS.RUNNING after the switch");
    end
    wait fork;
    wait_idle(100000, "traffic across frequency switches");
  endtask

  `include "ard_tb_tests_rt.svh"
  `include "ard_tb_tests_qos.svh"
  `include "ard_tb_tests_modes.svh"
  `include "ard_tb_tests_pwr.svh"
  `include "ard_tb_tests_ecc.svh"
  `include "ard_tb_tests_ecc_wait.svh"
  `include "ard_tb_tests_ecc_rt.svh"
  `include "ard_tb_tests_ecc_rt2.svh"
  `include "ard_tb_tests_rt_corner.svh"
  `include "ard_tb_tests_cnt.svh"
  `include "ard_tb_tests_axi.svh"
  `include "ard_tb_tests_cov.svh"
  `include "ard_tb_tests_ecc_stall.svh"
  `include "ard_tb_tests_bound.svh"
  `include "ard_tb_tests_freq_ack.svh"
  `include "ard_tb_tests_reinit.svh"
  `include "ard_tb_tests_reinit_slow.svh"
  `include "ard_tb_tests_reinit_race.svh"
  `include "ard_tb_tests_csr_w1c.svh"
  `include "ard_tb_tests_insert_age.svh"
  `include "ard_tb_tests_age_flood.svh"
  `include "ard_tb_tests_sva_rules.svh"
  `include "ard_tb_tests_util_streams.svh"
  `include "ard_tb_tests_rt_hot.svh"
  `include "ard_tb_tests_rt_wb.svh"
  `include "ard_tb_tests_ecc_wb_ref.svh"

  // Select and run the test
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2000000;
    void'($urandom(seed));
    load_timing_table();
    set_default_config();
    clear_latency();
    if ($test$plusargs("dram_verbose")) u_dram.verbose = 1;
    $display("test %s seed %0d", test_name, seed);
    cfg_page = seed % 3;

    case (test_name)
      "smoke": begin
        cfg_page = ARD_PAGE_OPEN;
        test_smoke();
      end
      "rand_all": test_rand_all(500, 1);
      "rand_start": begin
        test_smoke();
        test_rand_all(60, 0);
      end
      "err_resp": test_err_resp();
      "same_id_ranks": begin
        cfg_page = ARD_PAGE_OPEN;
        test_same_id_ranks();
      end
      "reset_mid": test_reset_mid();
      "freq_switch": test_freq_switch();
      "rt_bound": test_rt_bound();
      "rand_modes": test_rand_modes();
      "qos_token": test_qos_token();
      "qos_aging": test_qos_aging();
      "qos_max_rd": test_qos_max_rd();
      "qos_ll_latency": test_qos_ll_latency();
      "id_return": test_id_return();
      "axi_long": test_axi_long();
      "slot_free": test_slot_free();
      "freq_multi": test_freq_multi();
      "freq_ref_rt": test_freq_ref_rt();
      "freq_reset": test_freq_reset();
      "pwr_states": test_pwr_states();
      "pwr_latency": begin
        cfg_page = ARD_PAGE_OPEN;
        test_pwr_latency();
      end
      "pwr_entry_race": begin
        cfg_page = ARD_PAGE_OPEN;
        test_pwr_entry_race();
      end
      "cnt_rand": begin
        cfg_page = ARD_PAGE_OPEN;
        test_cnt_rand();
      end
      "cnt_idle": test_cnt_idle();
      "cnt_waste": test_cnt_waste();
      "cnt_rt": test_cnt_rt();
      "partial_then_read": test_partial_then_read();
      "phy_drop": test_phy_fault(1);
      "phy_stray": test_phy_fault(0);
      "lat_idle": begin
        cfg_page = ARD_PAGE_OPEN;
        test_lat_idle();
      end
      "util_seq": begin
        cfg_page = ARD_PAGE_OPEN;
        test_util(1);
      end
      "util_rand": begin
        cfg_page = ARD_PAGE_OPEN;
        test_util(0);
      end
      default: begin
        bit known;
        run_ecc_test(test_name, known);
        if (!known) run_ecc_rt2_test(test_name, known);
        if (!known) run_cov_test(test_name, known);
        if (!known) run_rt_corner_test(test_name, known);
        if (!known) run_stall_test(test_name, known);
        if (!known) run_bound_test(test_name, known);
        if (!known) run_freq_ack_test(test_name, known);
        if (!known) run_reinit_test(test_name, known);
        if (!known) run_reinit_slow_test(test_name, known);
        if (!known) run_reinit_race_test(test_name, known);
        if (!known) run_csr_w1c_test(test_name, known);
        if (!known) run_insert_age_test(test_name, known);
        if (!known) run_age_flood_test(test_name, known);
        if (!known) run_sva_rules_test(test_name, known);
        if (!known) run_util_streams_test(test_name, known);
        if (!known) run_rt_hot_test(test_name, known);
        if (!known) run_rt_wb_test(test_name, known);
        if (!known) run_ecc_wb_ref_test(test_name, known);
        if (!known) fail($sformatf("unknown test %s", test_name));
      end
    endcase
    repeat (100) @(posedge clk);
    finish_test();
  end

endmodule
