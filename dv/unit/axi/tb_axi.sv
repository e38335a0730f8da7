// AXI port unit testbench

module tb_axi;

  localparam NP = 8;
  localparam MEM_BYTES = 65536;
  localparam REGION = 8192;
  localparam [33:0] LIMIT = 34'h0_0000_F800;
  localparam BAD_LO = 32'hF000;
  localparam BAD_HI = 32'hF400;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  int cyc = 0;
  always @(posedge clk) cyc <= cyc + 1;

  // Score
  int n_pass = 0;
  int n_fail = 0;

  task automatic fail(input string msg);
    n_fail++;
    $display("[%0d] FAIL %s", cyc, msg);
  endtask

  // Configuration
  logic         seq_running = 1'b0;
  logic         csr_bl32 = 1'b1;

  // AXI master side, one entry per port
  logic         awvalid_a          [NP];
  logic [  7:0] awid_a             [NP];
  logic [ 32:0] awaddr_a           [NP];
  logic [  7:0] awlen_a            [NP];
  logic [  2:0] awsize_a           [NP];
  logic [  1:0] awburst_a          [NP];
  logic         wvalid_a           [NP];
  logic [127:0] wdata_a            [NP];
  logic [ 15:0] wstrb_a            [NP];
  logic         wlast_a            [NP];
  logic         bready_a           [NP];
  logic         arvalid_a          [NP];
  logic [  7:0] arid_a             [NP];
  logic [ 32:0] araddr_a           [NP];
  logic [  7:0] arlen_a            [NP];
  logic [  2:0] arsize_a           [NP];
  logic [  1:0] arburst_a          [NP];
  logic         rready_a           [NP];

  wire [7:0] s_awvalid, s_awready, s_wvalid, s_wready, s_wlast, s_bvalid, s_bready;
  wire [7:0] s_arvalid, s_arready, s_rvalid, s_rready, s_rlast;
  wire [8*8-1:0] s_awid, s_awlen, s_bid, s_arid, s_arlen, s_rid;
  wire [8*33-1:0] s_awaddr, s_araddr;
  wire [8*3-1:0] s_awsize, s_arsize;
  wire [8*2-1:0] s_awburst, s_arburst, s_bresp, s_rresp;
  wire [8*128-1:0] s_wdata, s_rdata;
  wire [8*16-1:0] s_wstrb;

  genvar gp;
  generate
    for (gp = 0; gp < NP; gp++) begin : g_pin
      assign s_awvalid[gp] = awvalid_a[gp];
      assign s_awid[gp*8+:8] = awid_a[gp];
      assign s_awaddr[gp*33+:33] = awaddr_a[gp];
      assign s_awlen[gp*8+:8] = awlen_a[gp];
      assign s_awsize[gp*3+:3] = awsize_a[gp];
      assign s_awburst[gp*2+:2] = awburst_a[gp];
      assign s_wvalid[gp] = wvalid_a[gp];
      assign s_wdata[gp*128+:128] = wdata_a[gp];
      assign s_wstrb[gp*16+:16] = wstrb_a[gp];
      assign s_wlast[gp] = wlast_a[gp];
      assign s_bready[gp] = bready_a[gp];
      assign s_arvalid[gp] = arvalid_a[gp];
      assign s_arid[gp*8+:8] = arid_a[gp];
      assign s_araddr[gp*33+:33] = araddr_a[gp];
      assign s_arlen[gp*8+:8] = arlen_a[gp];
      assign s_arsize[gp*3+:3] = arsize_a[gp];
      assign s_arburst[gp*2+:2] = arburst_a[gp];
      assign s_rready[gp] = rready_a[gp];
    end
  endgenerate

  // Downstream side
  logic [7:0] rd_take = 8'd0;
  logic [7:0] wr_take = 8'd0;
  wire [7:0] axi_rd_valid, axi_wr_valid, axi_rd_done;
  wire [7:0] qos_rd_ready = axi_rd_valid & rd_take;
  wire [7:0] qos_wr_ready = axi_wr_valid & wr_take;
  wire [8*33-1:0] axi_rd_addr, axi_wr_addr;
  wire [8*7-1:0] axi_rd_rbl, axi_wr_wbl;
  wire [8*64-1:0] axi_wr_mask;
  wire [127:0] axi_wb_rd_data;
  wire axi_merge_done, axi_fwd_done;
  wire [7:0] axi_rd_waste_valid, axi_rlat_valid;
  wire [8*7-1:0] axi_rd_waste;
  wire [8*16-1:0] axi_rlat;

  logic [7:0] txq_wr_vis = 8'd0;
  logic txq_fwd_valid = 1'b0;
  logic [6:0] txq_fwd_wbl = 7'd0, txq_fwd_rbl = 7'd0;
  logic txq_mrg_valid = 1'b0;
  logic [6:0] txq_mrg_src = 7'd0, txq_mrg_dst = 7'd0;
  logic [63:0] txq_mrg_mask = 64'd0;
  logic txq_free_valid = 1'b0;
  logic [6:0] txq_free_wbl = 7'd0;
  logic dp_wb_rd_en = 1'b0;
  logic [6:0] dp_wb_rd_line = 7'd0;
  logic [1:0] dp_wb_rd_beat = 2'd0;
  logic dp_wbl_free_valid = 1'b0;
  logic [6:0] dp_wbl_free_line = 7'd0;
  logic dp_rb_wr_valid = 1'b0;
  logic [6:0] dp_rb_wr_line = 7'd0;
  logic [1:0] dp_rb_wr_beat = 2'd0;
  logic [127:0] dp_rb_wr_data = 128'd0;
  logic dp_rb_wr_err = 1'b0;
  logic dp_wb_wr_valid = 1'b0;
  logic [6:0] dp_wb_wr_line = 7'd0;
  logic [1:0] dp_wb_wr_beat = 2'd0;
  logic [127:0] dp_wb_wr_data = 128'd0;
  logic [15:0] dp_wb_wr_strb = 16'd0;

  ard_axi dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .seq_running      (seq_running),
      .map_data_limit   (LIMIT),
      .csr_bl32         (csr_bl32),
      .s_awvalid        (s_awvalid),
      .s_awready        (s_awready),
      .s_awid           (s_awid),
      .s_awaddr         (s_awaddr),
      .s_awlen          (s_awlen),
      .s_awsize         (s_awsize),
      .s_awburst        (s_awburst),
      .s_wvalid         (s_wvalid),
      .s_wready         (s_wready),
      .s_wdata          (s_wdata),
      .s_wstrb          (s_wstrb),
      .s_wlast          (s_wlast),
      .s_bvalid         (s_bvalid),
      .s_bready         (s_bready),
      .s_bid            (s_bid),
      .s_bresp          (s_bresp),
      .s_arvalid        (s_arvalid),
      .s_arready        (s_arready),
      .s_arid           (s_arid),
      .s_araddr         (s_araddr),
      .s_arlen          (s_arlen),
      .s_arsize         (s_arsize),
      .s_arburst        (s_arburst),
      .s_rvalid         (s_rvalid),
      .s_rready         (s_rready),
      .s_rid            (s_rid),
      .s_rdata          (s_rdata),
      .s_rresp          (s_rresp),
      .s_rlast          (s_rlast),
      .qos_rd_ready     (qos_rd_ready),
      .qos_wr_ready     (qos_wr_ready),
      .axi_rd_valid     (axi_rd_valid),
      .axi_rd_addr      (axi_rd_addr),
      .axi_rd_rbl       (axi_rd_rbl),
      .axi_wr_valid     (axi_wr_valid),
      .axi_wr_addr      (axi_wr_addr),
      .axi_wr_wbl       (axi_wr_wbl),
      .axi_wr_mask      (axi_wr_mask),
      .axi_rd_done      (axi_rd_done),
      .txq_wr_vis       (txq_wr_vis),
      .txq_fwd_valid    (txq_fwd_valid),
      .txq_fwd_wbl      (txq_fwd_wbl),
      .txq_fwd_rbl      (txq_fwd_rbl),
      .txq_mrg_valid    (txq_mrg_valid),
      .txq_mrg_src      (txq_mrg_src),
      .txq_mrg_dst      (txq_mrg_dst),
      .txq_mrg_mask     (txq_mrg_mask),
      .txq_free_valid   (txq_free_valid),
      .txq_free_wbl     (txq_free_wbl),
      .dp_wb_rd_en      (dp_wb_rd_en),
      .dp_wb_rd_line    (dp_wb_rd_line),
      .dp_wb_rd_beat    (dp_wb_rd_beat),
      .axi_wb_rd_data   (axi_wb_rd_data),
      .dp_wbl_free_valid(dp_wbl_free_valid),
      .dp_wbl_free_line (dp_wbl_free_line),
      .dp_rb_wr_valid   (dp_rb_wr_valid),
      .dp_rb_wr_line    (dp_rb_wr_line),
      .dp_rb_wr_beat    (dp_rb_wr_beat),
      .dp_rb_wr_data    (dp_rb_wr_data),
      .dp_rb_wr_err     (dp_rb_wr_err),
      .dp_wb_wr_valid   (dp_wb_wr_valid),
      .dp_wb_wr_line    (dp_wb_wr_line),
      .dp_wb_wr_beat    (dp_wb_wr_beat),
      .dp_wb_wr_data    (dp_wb_wr_data),
      .dp_wb_wr_strb    (dp_wb_wr_strb),
      .axi_merge_done   (axi_merge_done),
      .axi_fwd_done     (axi_fwd_done),
      .axi_rd_waste_valid(axi_rd_waste_valid),
      .axi_rd_waste     (axi_rd_waste),
      .axi_rlat_valid   (axi_rlat_valid),
      .axi_rlat         (axi_rlat)
  );

  // Reference memory (what AXI ordering requires) and the DRAM model behind the controller
  logic [7:0] ref_mem[MEM_BYTES];
  logic [7:0] dram[MEM_BYTES];

  // Test controls
  bit abort = 0;
  bit fast = 0;
  bit slow = 0;
  int pool_closed_w = 0;
  int pool_closed_r = 0;
  logic [NP-1:0] r_stall = '0;
  int rd_taken[NP];
  int acc_bytes;

  function automatic int unsigned rnd(input int unsigned lo, input int unsigned hi);
    return lo + ($urandom % (hi - lo + 1));
  endfunction

  // Beat error pattern of the poisoned window
  function automatic bit bad_beat(input int unsigned acc_addr, input int k);
    return (acc_addr >= BAD_LO) && (acc_addr < BAD_HI) && ((((acc_addr >> 5) ^ k) & 3) == 1);
  endfunction

  // Address of beat i of a burst
  function automatic int unsigned beat_addr(input int unsigned a, input int len, input int size,
                                            input int burst, input int i);
    int unsigned nb = 1 << size;
    int unsigned cont, base;
    if (burst == 2) begin
      cont = (len + 1) * nb;
      base = a - (a % cont);
      return base + ((a - base) + i * nb) % cont;
    end
    if (i == 0) return a;
    return (a - (a % nb)) + i * nb;
  endfunction

  // Lanes carried by a beat
  function automatic logic [15:0] beat_lanes(input int unsigned ba, input int size);
    int unsigned nb = 1 << size;
    int unsigned lo = ba % 16;
    int unsigned hi = ((ba - (ba % nb)) % 16) + nb;
    logic [15:0] m = 16'd0;
    for (int l = 0; l < 16; l++) if (l >= lo && l < hi) m[l] = 1'b1;
    return m;
  endfunction

  // Outstanding operations of a port, used to keep reads and writes of the same bytes apart
  class op_c;
    int unsigned lo, hi;
    bit wr;
    bit done;
  endclass

  class rd_c;
    logic [7:0] id;
    int nbeats;
    logic [127:0] data[$];
    logic [15:0] lanes[$];
    logic [1:0] resp[$];
    bit chk[$];
    op_c op;
  endclass

  typedef struct {
    logic [7:0]  id;
    logic [32:0] addr;
    logic [7:0]  len;
    logic [2:0]  size;
    logic [1:0]  burst;
  } ax_t;

  typedef struct {
    logic [127:0] data;
    logic [15:0]  strb;
    logic         last;
  } w_t;

  typedef struct {
    logic [7:0] id;
    logic [1:0] resp;
    int cum;
    op_c op;
  } b_t;

  typedef struct {
    int unsigned addr;
    logic [63:0] mask;
  } acc_t;

  op_c ops[NP][$];
  ax_t awq[NP][$];
  w_t wq[NP][$];
  b_t bexp[NP][$];
  ax_t arq[NP][$];
  rd_c rexp[NP][$];
  rd_c rcur[NP];
  int r_beat[NP];
  acc_t wacc_exp[NP][$];
  int unsigned racc_exp[NP][$];
  int wacc_total[NP];
  int vis_given[NP];
  logic [15:0] no_strb[$];

  // Accesses of a burst in transfer order, a new one whenever the access address changes
  function automatic int expect_accesses(input int p, input ax_t b, input bit wr,
                                         input logic [15:0] strbs[$]);
    int n = 0;
    int unsigned prev = 0;
    acc_t a;
    for (int i = 0; i <= b.len; i++) begin
      int unsigned ba = beat_addr(b.addr, b.len, b.size, b.burst, i);
      int unsigned acc = ba - (ba % acc_bytes);
      logic [15:0] ln = beat_lanes(ba, b.size);
      if (i == 0 || acc != prev) begin
        if (i != 0) begin
          if (wr) wacc_exp[p].push_back(a);
          else racc_exp[p].push_back(a.addr);
        end
        a.addr = acc;
        a.mask = 64'd0;
        n++;
      end
      prev = acc;
      if (wr) begin
        for (int l = 0; l < 16; l++)
        if (ln[l] && strbs[i][l]) a.mask[((ba&~32'hf)%acc_bytes)+l] = 1'b1;
      end
    end
    if (wr) wacc_exp[p].push_back(a);
    else racc_exp[p].push_back(a.addr);
    return n;
  endfunction

  // Retire finished operations
  function automatic void prune(input int p);
    for (int i = ops[p].size() - 1; i >= 0; i--) if (ops[p][i].done) ops[p].delete(i);
  endfunction

  function automatic bit conflict(input int p, input int unsigned lo, input int unsigned hi,
                                  input bit wr);
    for (int i = 0; i < ops[p].size(); i++) begin
      if (!ops[p][i].done && ops[p][i].wr != wr && lo <= ops[p][i].hi && ops[p][i].lo <= hi)
        return 1;
    end
    return 0;
  endfunction

  // Build one random burst of port p
  task automatic gen_burst(input int p, input bit wr, input int kind, output ax_t b,
                           output logic [1:0] resp);
    int unsigned base = p * REGION;
    int unsigned rsize = (p == NP - 1) ? REGION - 2048 : REGION;
    int unsigned a, nb, len, size, burst;
    size  = rnd(0, 4);
    nb    = 1 << size;
    burst = 1;
    if (kind < 12) begin
      burst = 2;
      case (rnd(
          0, 3
      ))
        0: len = 1;
        1: len = 3;
        2: len = 7;
        default: len = 15;
      endcase
    end else if (kind < 20 || (slow && kind < 70)) begin
      len = rnd(0, 255);
    end else begin
      len = rnd(0, 15);
    end
    if (rnd(0, 1)) a = base + rnd(0, 511);
    else a = base + rnd(0, rsize - 1);
    if (p == NP - 1 && rnd(0, 3) == 0) a = BAD_LO + rnd(0, BAD_HI - BAD_LO - 1);
    if (burst == 2) a = a - (a % nb);
    // Keep INCR inside its 4 KB page and the region
    if (burst == 1) begin
      while (len > 0 && (((a - (a % nb)) + (len + 1) * nb - 1) / 4096 != a / 4096 ||
                         (a - (a % nb)) + (len + 1) * nb > base + rsize))
      len = len / 2;
      if ((a - (a % nb)) + nb > base + rsize) a = base;
    end
    resp = 2'd0;
    // Error cases: FIXED bursts and addresses beyond the limit
    if (kind == 90) begin
      burst = 0;
      resp  = 2'd2;
    end else if (kind == 91) begin
      a = 32'hF800 + rnd(0, 2047);
      a = a - (a % nb);
      burst = 1;
      len = rnd(0, 3);
      if ((a % 4096) + (len + 1) * nb > 4096) len = 0;
      resp = 2'd3;
    end else if (kind >= 93) begin
      // Whole aligned access, later read back, so the read can be forwarded
      size = 4;
      nb = 16;
      burst = 1;
      len = acc_bytes / 16 - 1;
      a = base + rnd(0, 15) * acc_bytes;
    end else if (kind == 92) begin
      a = 32'hF7F0 - (32'hF7F0 % nb);
      burst = 1;
      nb = 1 << size;
      len = 32 / nb;
      if (len == 0) len = 1;
      if (((a % 4096) + (len + 1) * nb) > 4096) len = (4096 - (a % 4096)) / nb - 1;
      resp = 2'd3;
    end
    b.id = 8'(rnd(0, 3));
    b.addr = 33'(a);
    b.len = 8'(len);
    b.size = 3'(size);
    b.burst = 2'(burst);
  endtask

  // Generator of one port
  int gens_running = 0;

  task automatic gen_port(input int p, input int nops);
    int  again = -1;
    ax_t last_b;
    gens_running++;
    for (int k = 0; k < nops && !abort; k++) begin
      ax_t b;
      logic [1:0] resp;
      int kind = (again >= 0) ? again : rnd(0, 99);
      bit wr = (again >= 0) ? 1'b0 : ((kind >= 93) ? 1'b1 : 1'(rnd(0, 1)));
      int unsigned lo, hi;
      op_c op = new;
      if (again >= 0) begin
        b = last_b;
        resp = 2'd0;
      end else gen_burst(p, wr, kind, b, resp);
      again = (kind >= 93 && wr) ? kind : -1;
      last_b = b;
      lo = 0;
      hi = 0;
      for (int i = 0; i <= b.len; i++) begin
        int unsigned ba = beat_addr(b.addr, b.len, b.size, b.burst, i);
        int unsigned blo = ba;
        int unsigned bhi = (ba - (ba % (1 << b.size))) + (1 << b.size) - 1;
        if (i == 0 || blo < lo) lo = blo;
        if (i == 0 || bhi > hi) hi = bhi;
      end
      if (resp != 0) begin
        lo = 1;
        hi = 0;
      end
      // Wait for clashing operations and a bounded number in flight
      while (!abort && (conflict(
          p, lo, hi, wr
      ) || ops[p].size() > 8)) begin
        @(negedge clk);
        prune(p);
      end
      if (abort) begin
        gens_running--;
        return;
      end
      op.lo   = lo;
      op.hi   = hi;
      op.wr   = wr;
      op.done = 0;
      ops[p].push_back(op);
      if (wr) begin
        b_t be;
        logic [15:0] strbs[$];
        for (int i = 0; i <= b.len; i++) begin
          w_t w;
          int unsigned ba = beat_addr(b.addr, b.len, b.size, b.burst, i);
          logic [15:0] ln = beat_lanes(ba, b.size);
          w.data = {$urandom, $urandom, $urandom, $urandom};
          w.strb = (kind >= 93) ? 16'hffff : (16'($urandom) | 16'($urandom));
          w.last = (i == b.len);
          if (resp == 0) begin
            for (int l = 0; l < 16; l++)
            if (ln[l] && w.strb[l]) ref_mem[(ba&~32'hf)+l] = w.data[l*8+:8];
          end
          wq[p].push_back(w);
          strbs.push_back(w.strb);
        end
        if (resp == 0) wacc_total[p] += expect_accesses(p, b, 1'b1, strbs);
        be.cum  = wacc_total[p];
        be.id   = b.id;
        be.resp = resp;
        be.op   = op;
        bexp[p].push_back(be);
        awq[p].push_back(b);
      end else begin
        rd_c r = new;
        r.id = b.id;
        r.nbeats = b.len + 1;
        r.op = op;
        for (int i = 0; i <= b.len; i++) begin
          int unsigned ba = beat_addr(b.addr, b.len, b.size, b.burst, i);
          logic [127:0] d = 128'd0;
          int unsigned acc = ba - (ba % acc_bytes);
          int k = (ba % acc_bytes) / 16;
          for (int l = 0; l < 16; l++) d[l*8+:8] = (resp == 0) ? ref_mem[(ba&~32'hf)+l] : 8'd0;
          r.data.push_back(d);
          r.lanes.push_back((resp == 0) ? beat_lanes(ba, b.size) : 16'hffff);
          r.resp.push_back((resp != 0) ? resp : (bad_beat(acc, k) ? 2'd2 : 2'd0));
          r.chk.push_back(resp != 0 || !bad_beat(acc, k));
        end
        if (resp == 0) void'(expect_accesses(p, b, 1'b0, no_strb));
        rexp[p].push_back(r);
        arq[p].push_back(b);
      end
      if (!fast) repeat (rnd(0, 4)) @(negedge clk);
    end
    gens_running--;
  endtask

  // Channel drivers
  task automatic drive_aw(input int p);
    forever begin
      ax_t b;
      while (awq[p].size() == 0) begin
        if (abort) return;
        @(negedge clk);
      end
      if (abort) return;
      b = awq[p].pop_front();
      awvalid_a[p] = 1'b1;
      awid_a[p] = b.id;
      awaddr_a[p] = b.addr;
      awlen_a[p] = b.len;
      awsize_a[p] = b.size;
      awburst_a[p] = b.burst;
      while (!s_awready[p] && !abort) @(negedge clk);
      if (abort) begin
        awvalid_a[p] = 1'b0;
        return;
      end
      @(negedge clk);
      awvalid_a[p] = 1'b0;
      if (!fast) repeat (rnd(0, 3)) @(negedge clk);
    end
  endtask

  task automatic drive_ar(input int p);
    forever begin
      ax_t b;
      while (arq[p].size() == 0) begin
        if (abort) return;
        @(negedge clk);
      end
      if (abort) return;
      b = arq[p].pop_front();
      arvalid_a[p] = 1'b1;
      arid_a[p] = b.id;
      araddr_a[p] = b.addr;
      arlen_a[p] = b.len;
      arsize_a[p] = b.size;
      arburst_a[p] = b.burst;
      while (!s_arready[p] && !abort) @(negedge clk);
      if (abort) begin
        arvalid_a[p] = 1'b0;
        return;
      end
      @(negedge clk);
      arvalid_a[p] = 1'b0;
      if (!fast) repeat (rnd(0, 3)) @(negedge clk);
    end
  endtask

  task automatic drive_w(input int p);
    forever begin
      w_t w;
      while (wq[p].size() == 0) begin
        if (abort) return;
        @(negedge clk);
      end
      if (abort) return;
      w = wq[p].pop_front();
      wvalid_a[p] = 1'b1;
      wdata_a[p] = w.data;
      wstrb_a[p] = w.strb;
      wlast_a[p] = w.last;
      while (!s_wready[p] && !abort) @(negedge clk);
      if (abort) begin
        wvalid_a[p] = 1'b0;
        return;
      end
      @(negedge clk);
      wvalid_a[p] = 1'b0;
      if (!fast && rnd(0, 3) == 0) repeat (rnd(1, 3)) @(negedge clk);
    end
  endtask

  // B and R monitors
  int r_first_cyc[NP];
  int r_last_cyc[NP];
  int w_first_cyc[NP];
  int w_last_cyc[NP];
  int checks_b = 0;
  int checks_r = 0;
  int n_r_passed = 0;
  logic [7:0] r_done_ids[NP][$];

  always @(negedge clk) begin
    if (rst_n && seq_running) begin
      if (!dut.u_wbuf.u_alloc.alloc_shared_ok_q) pool_closed_w++;
      if (!dut.u_rbuf.u_alloc.alloc_shared_ok_q) pool_closed_r++;
    end
    if (rst_n) begin
      for (int p = 0; p < NP; p++) begin
        // Ready patterns of this cycle
        bready_a[p] = fast ? 1'b1 : (rnd(0, 3) != 0);
        rready_a[p] = r_stall[p] ? 1'b0 : (fast ? 1'b1 : (rnd(0, 4) != 0));
        // W handshakes, for the throughput check
        if (s_wvalid[p] && s_wready[p]) begin
          if (w_first_cyc[p] < 0) w_first_cyc[p] = cyc;
          w_last_cyc[p] = cyc;
        end
        if (s_bvalid[p] && bready_a[p]) begin
          if (bexp[p].size() == 0) fail($sformatf("port %0d unexpected B", p));
          else begin
            automatic b_t be = bexp[p].pop_front();
            if (s_bid[p*8+:8] !== be.id || s_bresp[p*2+:2] !== be.resp)
              fail($sformatf(
                   "port %0d B id %0h resp %0d, expected id %0h resp %0d",
                   p,
                   s_bid[p*8+:8],
                   s_bresp[p*2+:2],
                   be.id,
                   be.resp
                   ));
            else n_pass++;
            if (vis_given[p] < be.cum)
              fail($sformatf(
                   "port %0d B after %0d visible accesses, needs %0d", p, vis_given[p], be.cum));
            be.op.done = 1;
            checks_b++;
          end
        end
        if (s_rvalid[p] && rready_a[p]) begin
          if (r_first_cyc[p] < 0) r_first_cyc[p] = cyc;
          r_last_cyc[p] = cyc;
          if (rcur[p] == null) begin
            automatic int found = -1;
            for (int i = 0; i < rexp[p].size(); i++)
            if (found < 0 && rexp[p][i].id == s_rid[p*8+:8]) found = i;
            if (found < 0) fail($sformatf("port %0d unexpected R id %0h", p, s_rid[p*8+:8]));
            else begin
              if (found > 0) n_r_passed++;
              rcur[p] = rexp[p][found];
              rexp[p].delete(found);
              r_beat[p] = 0;
            end
          end
          if (rcur[p] != null) begin
            automatic rd_c r = rcur[p];
            automatic int i = r_beat[p];
            automatic logic [127:0] got = s_rdata[p*128+:128];
            automatic bit ok = 1;
            if (s_rid[p*8+:8] !== r.id) begin
              fail($sformatf("port %0d R id %0h inside burst of id %0h", p, s_rid[p*8+:8], r.id));
              ok = 0;
            end
            if (s_rresp[p*2+:2] !== r.resp[i]) begin
              fail($sformatf(
                   "port %0d R beat %0d resp %0d expected %0d", p, i, s_rresp[p*2+:2], r.resp[i]));
              ok = 0;
            end
            if (r.chk[i]) begin
              automatic bit dok = 1;
              for (int l = 0; l < 16; l++)
              if (r.lanes[i][l] && got[l*8+:8] !== r.data[i][l*8+:8]) dok = 0;
              if (!dok) begin
                fail($sformatf(
                     "port %0d R beat %0d id %0h data %h expected %h lanes %h",
                     p,
                     i,
                     r.id,
                     got,
                     r.data[i],
                     r.lanes[i]
                     ));
                ok = 0;
              end
            end
            if (s_rlast[p] !== (i == r.nbeats - 1)) begin
              fail($sformatf("port %0d RLAST %0d on beat %0d of %0d", p, s_rlast[p], i, r.nbeats));
              ok = 0;
            end
            r_beat[p]++;
            if (s_rlast[p] || r_beat[p] == r.nbeats) begin
              r_done_ids[p].push_back(r.id);
              r.op.done = 1;
              rcur[p]   = null;
              checks_r++;
              if (ok) n_pass++;
            end
          end
        end
      end
    end
  end

  // Model of the arbiter, queues and data path behind the ports
  typedef struct {
    int port;
    int unsigned addr;
    logic [6:0] line;
    logic [63:0] mask;
    int ready_cyc;
    bit merging;
    bit streaming;
    bit fwd_src;
    bit rmw;
    int hold_cyc;
  } wr_ent_t;

  typedef struct {
    int port;
    int unsigned addr;
    logic [6:0] line;
    int ready_cyc;
  } rd_ent_t;

  wr_ent_t wents[$];
  rd_ent_t rents[$];
  int vis_owed[NP];
  int done_exp[NP];
  int done_got[NP];
  bit wbl_live[128];
  bit mg_busy = 0;
  logic [6:0] mg_src_line;
  logic [6:0] mg_dst_line;
  bit fw_busy = 0;
  logic [6:0] fw_src_line;
  int fw_port;
  bit st_active = 0;
  wr_ent_t st_ent;
  int st_beat;
  bit cap_valid = 0;
  bit rmw_mode = 0;
  bit hold_on = 0;
  int unsigned hold_lo = 0, hold_hi = 0;
  bit rm_active = 0;
  logic [6:0] rm_line;
  int rm_beat;
  int rm_prev_beat = -1;
  int n_rmw = 0, n_rmw_beats = 0, n_w_refused = 0, n_mg_stepped = 0;
  int cap_beat;
  bit cap_last;
  bit rt_active = 0;
  rd_ent_t rt_ent;
  int rt_beat;
  int n_merge = 0, n_adopt = 0, n_fwd = 0, n_dram_wr = 0, n_dram_rd = 0;
  int first_rb_cyc = -1;
  logic [7:0] last_rd_valid = 8'd0, last_wr_valid = 8'd0;
  bit last_running = 0;

  function automatic int find_line_youngest(input int unsigned addr);
    for (int i = wents.size() - 1; i >= 0; i--) if (wents[i].addr == addr) return i;
    return -1;
  endfunction

  function automatic int find_wbl(input logic [6:0] line);
    foreach (wents[i]) if (wents[i].line == line) return i;
    return -1;
  endfunction

  function automatic logic [63:0] full_mask();
    return (acc_bytes == 64) ? 64'hffff_ffff_ffff_ffff : 64'h0000_0000_ffff_ffff;
  endfunction

  // An entry filling by read-modify-write, or whose last fill beat is not yet readable
  function automatic bit locked(input wr_ent_t e);
    return e.rmw || cyc < e.hold_cyc;
  endfunction

  always @(negedge clk) begin
    int nbeat;
    nbeat = acc_bytes / 16;
    txq_wr_vis = 8'd0;
    txq_fwd_valid = 1'b0;
    txq_mrg_valid = 1'b0;
    txq_free_valid = 1'b0;
    dp_wb_rd_en = 1'b0;
    dp_wbl_free_valid = 1'b0;
    dp_rb_wr_valid = 1'b0;
    dp_rb_wr_err = 1'b0;
    dp_wb_wr_valid = 1'b0;
    rd_take = 8'd0;
    wr_take = 8'd0;
    if (rst_n && !abort) begin
      // No access leaves a port while the controller is not running
      for (int p = 0; p < NP; p++) begin
        if (axi_rd_valid[p] && !last_rd_valid[p] && !last_running)
          fail($sformatf("port %0d read access offered while not running", p));
        if (axi_wr_valid[p] && !last_wr_valid[p] && !last_running)
          fail($sformatf("port %0d write access offered while not running", p));
      end
      last_rd_valid = axi_rd_valid;
      last_wr_valid = axi_wr_valid;
      last_running  = seq_running;

      // Completion pulses
      for (int p = 0; p < NP; p++) if (axi_rd_done[p]) done_got[p]++;
      if (axi_merge_done) begin
        automatic int e;
        if (!mg_busy) fail("merge done without a merge");
        e = find_wbl(mg_dst_line);
        if (e >= 0) wents[e].merging = 0;
        wbl_live[mg_src_line] = 0;
        mg_busy = 0;
      end
      if (axi_fwd_done) begin
        automatic int e;
        if (!fw_busy) fail("forward done without a forward");
        e = find_wbl(fw_src_line);
        if (e >= 0) wents[e].fwd_src = 0;
        done_exp[fw_port]++;
        fw_busy = 0;
      end

      // DRAM write data arrives the cycle after its read
      if (cap_valid) begin
        for (int b = 0; b < 16; b++) begin
          if (st_ent.mask[cap_beat*16+b]) dram[st_ent.addr+cap_beat*16+b] = axi_wb_rd_data[b*8+:8];
        end
        if (cap_last) begin
          dp_wbl_free_valid = 1'b1;
          dp_wbl_free_line = st_ent.line;
          wbl_live[st_ent.line] = 0;
          n_dram_wr++;
        end
        cap_valid = 0;
      end

      // Visibility, in order per port
      for (int p = 0; p < NP; p++) begin
        if (vis_owed[p] > 0 && (fast || rnd(0, 2) != 0)) begin
          txq_wr_vis[p] = 1'b1;
          vis_owed[p]--;
          vis_given[p]++;
        end
      end

      if (seq_running) begin
        // Take one write access
        automatic int wp = rnd(0, NP - 1);
        for (int s = 0; s < NP; s++) begin
          automatic int p = (wp + s) % NP;
          if (axi_wr_valid[p] && (fast || rnd(0, 2) == 0) && wr_take == 8'd0) begin
            automatic wr_ent_t n;
            automatic int y;
            automatic bit taken = 0;
            wr_take[p] = 1'b1;
            n.port = p;
            n.addr = axi_wr_addr[p*33+:32];
            n.line = axi_wr_wbl[p*7+:7];
            n.mask = axi_wr_mask[p*64+:64];
            n.ready_cyc = cyc + (fast ? 0 : (slow ? rnd(100, 400) : rnd(0, 80)));
            n.merging = 0;
            n.streaming = 0;
            n.fwd_src = 0;
            n.rmw = 0;
            n.hold_cyc = 0;
            if (wbl_live[n.line]) fail($sformatf("write line %0d handed out twice", n.line));
            if (wacc_exp[p].size() == 0) fail($sformatf("port %0d unexpected write access", p));
            else begin
              automatic acc_t e = wacc_exp[p].pop_front();
              if (e.addr != n.addr || e.mask != n.mask)
                fail($sformatf(
                     "port %0d write access %h mask %h, expected %h mask %h",
                     p,
                     n.addr,
                     n.mask,
                     e.addr,
                     e.mask
                     ));
            end
            if (n.addr % acc_bytes != 0)
              fail($sformatf("write access address %h unaligned", n.addr));
            if ((n.mask & ~full_mask()) != 0) fail("write mask beyond the access");
            wbl_live[n.line] = 1;
            vis_owed[p]++;
            y = find_line_youngest(n.addr);
            if (y >= 0 && !wents[y].merging && !wents[y].streaming && !wents[y].fwd_src &&
                !locked(wents[y]) && !mg_busy &&
                rnd(
                    0, 1
                )) begin
              if ((wents[y].mask & ~n.mask) == 0 && rnd(0, 1)) begin
                // Adopt the newer covering line
                txq_free_valid = 1'b1;
                txq_free_wbl = wents[y].line;
                wbl_live[wents[y].line] = 0;
                wents[y].line = n.line;
                wents[y].mask = n.mask;
                n_adopt++;
              end else begin
                txq_mrg_valid = 1'b1;
                txq_mrg_src = n.line;
                txq_mrg_dst = wents[y].line;
                txq_mrg_mask = n.mask;
                mg_src_line = n.line;
                mg_dst_line = wents[y].line;
                wents[y].mask = wents[y].mask | n.mask;
                wents[y].merging = 1;
                mg_busy = 1;
                n_merge++;
              end
              taken = 1;
            end
            if (!taken) wents.push_back(n);
          end
        end

        // Take one read access
        wp = rnd(0, NP - 1);
        for (int s = 0; s < NP; s++) begin
          automatic int p = (wp + s) % NP;
          if (axi_rd_valid[p] && (fast || rnd(0, 2) == 0) && rd_take == 8'd0) begin
            automatic rd_ent_t n;
            rd_take[p] = 1'b1;
            rd_taken[p]++;
            n.port = p;
            n.addr = axi_rd_addr[p*33+:32];
            n.line = axi_rd_rbl[p*7+:7];
            n.ready_cyc = cyc + (fast ? 0 : (slow ? rnd(100, 400) : rnd(0, 60)));
            if (n.addr % acc_bytes != 0)
              fail($sformatf("read access address %h unaligned", n.addr));
            if (racc_exp[p].size() == 0) fail($sformatf("port %0d unexpected read access", p));
            else if (racc_exp[p].pop_front() != n.addr)
              fail($sformatf("port %0d read access %h out of order", p, n.addr));
            rents.push_back(n);
          end
        end
      end

      // Start a read-modify-write fill of the oldest partial entry of a line
      if (rmw_mode && !rm_active && rnd(0, 3) == 0) begin
        for (int i = 0; i < wents.size() && !rm_active; i++) begin
          automatic bit older = 0;
          for (int j = 0; j < i; j++) if (wents[j].addr == wents[i].addr) older = 1;
          if (!older && !wents[i].merging && !wents[i].fwd_src && !locked(wents[i]) &&
              (wents[i].mask & full_mask()) != full_mask() &&
              !(st_active && st_ent.addr == wents[i].addr)) begin
            wents[i].rmw = 1;
            rm_active = 1;
            rm_line = wents[i].line;
            rm_beat = 0;
          end
        end
      end

      // Send fill beats in ascending order, with gaps, the DRAM bytes under the inverted mask
      if (rm_active && (fast || rnd(0, 3) != 0)) begin
        automatic int e = find_wbl(rm_line);
        if (e < 0) begin
          fail($sformatf("read-modify-write entry of line %0d lost", rm_line));
          rm_active = 0;
        end else begin
          automatic logic [127:0] d;
          automatic logic [15:0] st;
          for (int b = 0; b < 16; b++) begin
            st[b] = !wents[e].mask[rm_beat*16+b];
            d[b*8+:8] = st[b] ? dram[wents[e].addr+rm_beat*16+b] : 8'($urandom);
          end
          if (rm_prev_beat == rm_beat) fail("fill beat repeated in consecutive cycles");
          dp_wb_wr_valid = 1'b1;
          dp_wb_wr_line = rm_line;
          dp_wb_wr_beat = 2'(rm_beat);
          dp_wb_wr_data = d;
          dp_wb_wr_strb = st;
          n_rmw_beats++;
          rm_beat++;
          if (rm_beat == nbeat) begin
            // The last beat is readable two cycles on
            wents[e].rmw = 0;
            wents[e].hold_cyc = cyc + 2;
            wents[e].mask = full_mask();
            rm_active = 0;
            n_rmw++;
          end
        end
      end
      rm_prev_beat = dp_wb_wr_valid ? int'(dp_wb_wr_beat) : -1;

      // DRAM write stream, oldest ready entry of its line first
      if (st_active) begin
        dp_wb_rd_en = 1'b1;
        dp_wb_rd_line = st_ent.line;
        dp_wb_rd_beat = 2'(st_beat);
        cap_valid = 1;
        cap_beat = st_beat;
        cap_last = (st_beat == nbeat - 1);
        st_beat++;
        if (st_beat == nbeat) st_active = 0;
      end else if (wents.size() > 0 && (fast || rnd(0, 1))) begin
        for (int i = 0; i < wents.size(); i++) begin
          automatic bit older = 0;
          for (int j = 0; j < i; j++) if (wents[j].addr == wents[i].addr) older = 1;
          if (!older && !wents[i].merging && !wents[i].fwd_src && !locked(wents[i]) &&
              wents[i].ready_cyc <= cyc) begin
            st_ent = wents[i];
            wents.delete(i);
            st_active = 1;
            st_beat   = 0;
            break;
          end
        end
        if (st_active) begin
          dp_wb_rd_en = 1'b1;
          dp_wb_rd_line = st_ent.line;
          dp_wb_rd_beat = 2'd0;
          cap_valid = 1;
          cap_beat = 0;
          cap_last = (nbeat == 1);
          st_beat = 1;
          if (st_beat == nbeat) st_active = 0;
        end
      end

      // Read returns and forwards
      if (!rt_active && rents.size() > 0) begin
        automatic int pick = fast ? 0 : rnd(0, rents.size() - 1);
        automatic int chosen = -1;
        automatic bit do_fwd = 0;
        for (int s = 0; s < rents.size() && chosen < 0; s++) begin
          automatic int i = (pick + s) % rents.size();
          automatic int y = find_line_youngest(rents[i].addr);
          automatic bit stream_hit = (st_active || cap_valid) && st_ent.addr == rents[i].addr;
          automatic bit held = hold_on && rents[i].addr >= hold_lo && rents[i].addr < hold_hi;
          if (rents[i].ready_cyc <= cyc && !stream_hit && !held) begin
            if (y < 0) chosen = i;
            else if (!fw_busy && !wents[y].merging && !locked(wents[y]) &&
                     (wents[y].mask & full_mask()) == full_mask() &&
                     !(rents[i].addr >= BAD_LO && rents[i].addr < BAD_HI)) begin
              chosen = i;
              do_fwd = 1;
            end
          end
        end
        if (chosen >= 0) begin
          automatic rd_ent_t r = rents[chosen];
          rents.delete(chosen);
          if (do_fwd) begin
            automatic int y = find_line_youngest(r.addr);
            txq_fwd_valid = 1'b1;
            txq_fwd_wbl = wents[y].line;
            txq_fwd_rbl = r.line;
            wents[y].fwd_src = 1;
            fw_busy = 1;
            fw_src_line = wents[y].line;
            fw_port = r.port;
            n_fwd++;
          end else begin
            rt_ent = r;
            rt_active = 1;
            rt_beat = 0;
          end
        end
      end
      if (rt_active) begin
        automatic logic [127:0] d;
        for (int b = 0; b < 16; b++) d[b*8+:8] = dram[rt_ent.addr+rt_beat*16+b];
        dp_rb_wr_valid = 1'b1;
        dp_rb_wr_line  = rt_ent.line;
        dp_rb_wr_beat  = 2'(rt_beat);
        dp_rb_wr_data  = d;
        dp_rb_wr_err   = bad_beat(rt_ent.addr, rt_beat);
        if (first_rb_cyc < 0) first_rb_cyc = cyc;
        rt_beat++;
        if (rt_beat == nbeat) begin
          rt_active = 0;
          done_exp[rt_ent.port]++;
          n_dram_rd++;
        end
      end
    end
  end

  // Slots refused to W beats, and merge reads that stepped aside for a fill beat
  always @(posedge clk) begin
    if (rst_n) begin
      if ((dut.u_wbuf.wb_want & dut.u_wbuf.wb_taken) != 4'd0) n_w_refused++;
      if (dut.u_wbuf.mg_active_q && !dut.u_wbuf.mg_rd_all_q && dp_wb_wr_valid &&
          dp_wb_wr_beat == dut.u_wbuf.mg_rd_beat_q)
        n_mg_stepped++;
    end
  end

  // Read latency and wasted read bytes, from the port pins. A burst's latency runs from its AR
  // handshake to its RLAST handshake, and same-ID bursts finish in AR order.
  typedef struct {
    logic [7:0] id;
    int cyc;
  } ar_hs_t;
  ar_hs_t ar_hs[NP][$];
  int lat_pend[NP][$];
  int n_lat_checked = 0;
  int waste_exp[NP];
  int waste_got[NP];

  function automatic int burst_waste(input logic [32:0] a, input int len, input int size,
                                     input int burst);
    int unsigned lo_acc = 0, hi_acc = 0, covered = 0;
    bit seen[int unsigned];
    for (int i = 0; i <= len; i++) begin
      int unsigned ba = beat_addr(a, len, size, burst, i);
      logic [15:0] ln = beat_lanes(ba, size);
      for (int l = 0; l < 16; l++) if (ln[l]) seen[(ba & ~32'hf) + l] = 1;
    end
    covered = seen.num();
    // Count the accesses the bytes fall in
    begin
      bit accs[int unsigned];
      foreach (seen[b]) accs[b - (b % acc_bytes)] = 1;
      return accs.num() * acc_bytes - covered;
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < NP; p++) begin
        ar_hs[p].delete();
        lat_pend[p].delete();
      end
    end else begin
      for (int p = 0; p < NP; p++) begin
        if (axi_rlat_valid[p]) begin
          if (lat_pend[p].size() == 0) fail($sformatf("port %0d latency reported without a burst", p));
          else begin
            automatic int e = lat_pend[p].pop_front();
            if (axi_rlat[p*16+:16] !== 16'(e))
              fail($sformatf("port %0d read latency %0d, expected %0d", p, axi_rlat[p*16+:16], e));
            else n_lat_checked++;
          end
        end
        if (axi_rd_waste_valid[p]) waste_got[p] += int'(axi_rd_waste[p*7+:7]);
        if (s_rvalid[p] && s_rready[p] && s_rlast[p]) begin
          automatic int f = -1;
          foreach (ar_hs[p][i]) if (f < 0 && ar_hs[p][i].id == s_rid[p*8+:8]) f = i;
          if (f < 0) fail($sformatf("port %0d RLAST without an AR of its ID", p));
          else begin
            lat_pend[p].push_back(cyc - ar_hs[p][f].cyc);
            ar_hs[p].delete(f);
          end
        end
        if (s_arvalid[p] && s_arready[p]) begin
          automatic logic [32:0] a = s_araddr[p*33+:33];
          automatic int len = int'(s_arlen[p*8+:8]);
          automatic int size = int'(s_arsize[p*3+:3]);
          automatic int burst = int'(s_arburst[p*2+:2]);
          automatic int unsigned top = 0;
          for (int i = 0; i <= len; i++) begin
            automatic int unsigned ba = beat_addr(a, len, size, burst, i);
            if (ba - (ba % (1 << size)) + (1 << size) - 1 > top) top = ba - (ba % (1 << size)) + (1 << size) - 1;
          end
          ar_hs[p].push_back('{s_arid[p*8+:8], cyc});
          if (burst != 0 && top < LIMIT)
            waste_exp[p] += burst_waste(a, len, size, burst);
        end
      end
    end
  end

  // Per-port workers
  task automatic run_ports(input int nops);
    for (int p = 0; p < NP; p++) begin
      automatic int pp = p;
      fork
        gen_port(pp, nops);
      join_none
    end
  endtask

  function automatic bit all_idle();
    if (gens_running != 0) return 0;
    for (int p = 0; p < NP; p++) begin
      if (awq[p].size() || wq[p].size() || arq[p].size() || bexp[p].size() || rexp[p].size() ||
          rcur[p] != null)
        return 0;
    end
    for (int p = 0; p < NP; p++) if (wacc_exp[p].size() || racc_exp[p].size()) return 0;
    return wents.size() == 0 && rents.size() == 0 && !st_active && !rt_active && !mg_busy &&
        !fw_busy && !cap_valid && !rm_active;
  endfunction

  task automatic drain(input string name, input int limit);
    int t = 0;
    while (!all_idle() && t < limit) begin
      @(negedge clk);
      t++;
    end
    if (!all_idle()) begin
      fail($sformatf("%s did not drain", name));
      for (int p = 0; p < NP; p++)
      $display(
          "  port %0d aw %0d w %0d ar %0d b %0d r %0d",
          p,
          awq[p].size(),
          wq[p].size(),
          arq[p].size(),
          bexp[p].size(),
          rexp[p].size()
      );
      $display("  wents %0d rents %0d", wents.size(), rents.size());
    end
    repeat (20) @(negedge clk);
  endtask

  // Every line is back in its free list apart from the ports' spares
  task automatic check_lines(input string name);
    int wfree = dut.u_wbuf.u_alloc.alloc_free_cnt_q;
    int rfree = dut.u_rbuf.u_alloc.alloc_free_cnt_q;
    int wsum = 0;
    for (int p = 0; p < NP; p++) begin
      if (waste_got[p] != waste_exp[p])
        fail($sformatf("%s port %0d wasted read bytes %0d, expected %0d", name, p, waste_got[p],
                       waste_exp[p]));
      else n_pass++;
      wsum += waste_got[p];
    end
    $display("[%0d] %s: %0d wasted read bytes, %0d latencies checked", cyc, name, wsum, n_lat_checked);
    for (int p = 0; p < NP; p++) begin
      if (done_got[p] != done_exp[p])
        fail($sformatf(
             "%s port %0d read done pulses %0d, expected %0d", name, p, done_got[p], done_exp[p]));
      else n_pass++;
    end
    if (wfree != 128 - 2 * NP || rfree != 128 - 2 * NP) begin
      fail($sformatf("%s free lines write %0d read %0d", name, wfree, rfree));
    end else n_pass++;
    // Check each port is charged for its two spares only
    for (int p = 0; p < NP; p++) begin
      int wheld = dut.u_wbuf.u_alloc.alloc_port_cnt_q[p*8+:8];
      int rheld = dut.u_rbuf.u_alloc.alloc_port_cnt_q[p*8+:8];
      if (wheld != 2 || rheld != 2)
        fail($sformatf(
             "%s port %0d holds write %0d read %0d lines, expected 2", name, p, wheld, rheld));
      else n_pass++;
    end
  endtask

  task automatic clear_model();
    for (int p = 0; p < NP; p++) begin
      ops[p].delete();
      awq[p].delete();
      wq[p].delete();
      bexp[p].delete();
      arq[p].delete();
      rexp[p].delete();
      rcur[p] = null;
      vis_owed[p] = 0;
      vis_given[p] = 0;
      wacc_total[p] = 0;
      wacc_exp[p].delete();
      racc_exp[p].delete();
      done_exp[p]  = 0;
      done_got[p]  = 0;
      waste_exp[p] = 0;
      waste_got[p] = 0;
      awvalid_a[p] = 0;
      wvalid_a[p]  = 0;
      arvalid_a[p] = 0;
    end
    gens_running = 0;
    wents.delete();
    rents.delete();
    foreach (wbl_live[i]) wbl_live[i] = 0;
    mg_busy   = 0;
    fw_busy   = 0;
    st_active = 0;
    rt_active = 0;
    cap_valid = 0;
    rm_active = 0;
  endtask

  // Toggle the running state now and then
  task automatic pause_now_and_then(input int count);
    for (int i = 0; i < count && !abort; i++) begin
      repeat (rnd(300, 600)) @(negedge clk);
      seq_running = 1'b0;
      repeat (rnd(30, 90)) @(negedge clk);
      seq_running = 1'b1;
    end
  endtask

  task automatic random_phase(input string name, input int nops, input int pauses);
    $display("[%0d] %s: %0d operations per port, %0d B accesses", cyc, name, nops, acc_bytes);
    run_ports(nops);
    fork
      pause_now_and_then(pauses);
      begin
        repeat (100) @(negedge clk);
        drain(name, 200000);
      end
    join
    $display(
        "[%0d] %s: %0d B, %0d R checked; %0d merges, %0d adopts, %0d forwards, %0d DRAM writes, %0d DRAM reads",
        cyc, name, checks_b, checks_r, n_merge, n_adopt, n_fwd, n_dram_wr, n_dram_rd);
  endtask

  // Reset with an access in the first cycle after it
  task automatic reset_and_start(input bit bl32);
    rst_n = 1'b0;
    seq_running = 1'b0;
    abort = 1;
    repeat (8) @(negedge clk);
    for (int p = 0; p < NP; p++) begin
      if (s_awready[p] || s_arready[p] || s_wready[p])
        fail($sformatf("port %0d ready in reset", p));
    end
    clear_model();
    for (int a = 0; a < MEM_BYTES; a++) ref_mem[a] = dram[a];
    csr_bl32 = bl32;
    acc_bytes = bl32 ? 64 : 32;
    abort = 0;
    @(negedge clk);
    rst_n = 1'b1;
    // Offer one read and one write on port 0 in the first cycle out of reset
    awvalid_a[0] = 1'b1;
    awid_a[0] = 8'h5a;
    awaddr_a[0] = 33'h40;
    awlen_a[0] = 8'd0;
    awsize_a[0] = 3'd4;
    awburst_a[0] = 2'd1;
    arvalid_a[0] = 1'b1;
    arid_a[0] = 8'h33;
    araddr_a[0] = 33'h1000;
    arlen_a[0] = 8'd3;
    arsize_a[0] = 3'd4;
    arburst_a[0] = 2'd1;
    #1;
    if (!s_awready[0] || !s_arready[0]) fail("AW or AR not ready in the first cycle after reset");
    else n_pass++;
    begin
      b_t  be;
      w_t  w;
      ax_t b;
      rd_c r = new;
      op_c op = new;
      op.lo = 1;
      op.hi = 0;
      op.wr = 1;
      b.id = 8'h5a;
      b.addr = 33'h40;
      b.len = 8'd0;
      b.size = 3'd4;
      b.burst = 2'd1;
      w.data = {4{$urandom}};
      w.strb = 16'hffff;
      w.last = 1'b1;
      for (int l = 0; l < 16; l++) ref_mem[32'h40+l] = w.data[l*8+:8];
      wq[0].push_back(w);
      be.id   = 8'h5a;
      be.resp = 0;
      be.op   = op;
      begin
        logic [15:0] strbs[$];
        for (int i = 0; i <= b.len; i++) strbs.push_back(16'hffff);
        wacc_total[0] += expect_accesses(0, b, 1'b1, strbs);
      end
      be.cum = wacc_total[0];
      bexp[0].push_back(be);
      r.id = 8'h33;
      r.nbeats = 4;
      r.op = new;
      for (int i = 0; i < 4; i++) begin
        logic [127:0] d;
        for (int l = 0; l < 16; l++) d[l*8+:8] = ref_mem[32'h1000+i*16+l];
        r.data.push_back(d);
        r.lanes.push_back(16'hffff);
        r.resp.push_back(2'd0);
        r.chk.push_back(1'b1);
      end
      b.id   = 8'h33;
      b.addr = 33'h1000;
      b.len  = 8'd3;
      void'(expect_accesses(0, b, 1'b0, no_strb));
      rexp[0].push_back(r);
    end
    @(negedge clk);
    awvalid_a[0] = 1'b0;
    arvalid_a[0] = 1'b0;
    for (int p = 0; p < NP; p++) begin
      automatic int pp = p;
      fork
        drive_aw(pp);
        drive_w(pp);
        drive_ar(pp);
      join_none
    end
    // Nothing is split before the controller runs
    repeat (150) @(negedge clk);
    if (axi_rd_valid != 0 || axi_wr_valid != 0) fail("access offered before the controller runs");
    else n_pass++;
    seq_running = 1'b1;
    drain("first access", 5000);
  endtask

  // Directed latency and throughput on an idle port
  task automatic directed_perf();
    ax_t b;
    fast = 1;
    $display("[%0d] directed: return latency and throughput", cyc);
    // Return latency of a single 64 B read
    begin
      rd_c r = new;
      int  t_rv = -1;
      r.id = 8'h11;
      r.nbeats = 4;
      r.op = new;
      for (int i = 0; i < 4; i++) begin
        logic [127:0] d;
        for (int l = 0; l < 16; l++) d[l*8+:8] = ref_mem[32'h200+i*16+l];
        r.data.push_back(d);
        r.lanes.push_back(16'hffff);
        r.resp.push_back(2'd0);
        r.chk.push_back(1'b1);
      end
      rexp[0].push_back(r);
      b.id = 8'h11;
      b.addr = 33'h200;
      b.len = 8'd3;
      b.size = 3'd4;
      b.burst = 2'd1;
      first_rb_cyc = -1;
      void'(expect_accesses(0, b, 1'b0, no_strb));
      arq[0].push_back(b);
      while (t_rv < 0) begin
        @(negedge clk);
        if (s_rvalid[0]) t_rv = cyc;
      end
      if (first_rb_cyc < 0 || t_rv - first_rb_cyc > 3)
        fail($sformatf("return latency %0d cycles", t_rv - first_rb_cyc));
      else begin
        n_pass++;
        $display("[%0d] return buffer write to RVALID: %0d cycles", cyc, t_rv - first_rb_cyc);
      end
      drain("latency", 2000);
    end
    // One W beat per cycle over a 64-beat burst
    begin
      b_t  be;
      op_c op = new;
      op.lo = 1;
      op.hi = 0;
      for (int i = 0; i < 64; i++) begin
        w_t w;
        w.data = {4{$urandom}};
        w.strb = 16'hffff;
        w.last = (i == 63);
        for (int l = 0; l < 16; l++) ref_mem[32'h400+i*16+l] = w.data[l*8+:8];
        wq[0].push_back(w);
      end
      be.id   = 8'h22;
      be.resp = 0;
      be.op   = op;
      bexp[0].push_back(be);
      b.id = 8'h22;
      b.addr = 33'h400;
      b.len = 8'd63;
      b.size = 3'd4;
      b.burst = 2'd1;
      w_first_cyc[0] = -1;
      begin
        logic [15:0] strbs[$];
        for (int i = 0; i <= b.len; i++) strbs.push_back(16'hffff);
        wacc_total[0] += expect_accesses(0, b, 1'b1, strbs);
      end
      bexp[0][bexp[0].size()-1].cum = wacc_total[0];
      awq[0].push_back(b);
      drain("write throughput", 5000);
      if (w_last_cyc[0] - w_first_cyc[0] > 63 + 2)
        fail($sformatf("64 W beats took %0d cycles", w_last_cyc[0] - w_first_cyc[0] + 1));
      else begin
        n_pass++;
        $display("[%0d] 64 W beats in %0d cycles", cyc, w_last_cyc[0] - w_first_cyc[0] + 1);
      end
    end
    // One R beat per cycle over a 64-beat burst
    begin
      rd_c r = new;
      r.id = 8'h23;
      r.nbeats = 64;
      r.op = new;
      for (int i = 0; i < 64; i++) begin
        logic [127:0] d;
        for (int l = 0; l < 16; l++) d[l*8+:8] = ref_mem[32'h400+i*16+l];
        r.data.push_back(d);
        r.lanes.push_back(16'hffff);
        r.resp.push_back(2'd0);
        r.chk.push_back(1'b1);
      end
      rexp[0].push_back(r);
      b.id = 8'h23;
      b.addr = 33'h400;
      b.len = 8'd63;
      b.size = 3'd4;
      b.burst = 2'd1;
      r_first_cyc[0] = -1;
      void'(expect_accesses(0, b, 1'b0, no_strb));
      arq[0].push_back(b);
      drain("read throughput", 5000);
      if (r_last_cyc[0] - r_first_cyc[0] > 63 + 8)
        fail($sformatf("64 R beats took %0d cycles", r_last_cyc[0] - r_first_cyc[0] + 1));
      else begin
        n_pass++;
        $display("[%0d] 64 R beats in %0d cycles", cyc, r_last_cyc[0] - r_first_cyc[0] + 1);
      end
    end
    fast = 0;
  endtask

  // Queue a 16 B INCR read checked against the reference memory
  task automatic queue_read(input int p, input logic [7:0] id, input int unsigned addr,
                            input int len);
    ax_t b;
    rd_c r = new;
    r.id = id;
    r.nbeats = len + 1;
    r.op = new;
    for (int i = 0; i <= len; i++) begin
      logic [127:0] d;
      for (int l = 0; l < 16; l++) d[l*8+:8] = ref_mem[addr+i*16+l];
      r.data.push_back(d);
      r.lanes.push_back(16'hffff);
      r.resp.push_back(2'd0);
      r.chk.push_back(1'b1);
    end
    rexp[p].push_back(r);
    b.id = id;
    b.addr = 33'(addr);
    b.len = 8'(len);
    b.size = 3'd4;
    b.burst = 2'd1;
    void'(expect_accesses(p, b, 1'b0, no_strb));
    arq[p].push_back(b);
  endtask

  // Return line quota while seven stalled ports hold the shared pool
  task automatic directed_quota();
    int taken;
    fast = 1;
    $display("[%0d] directed: return line quota with the shared pool used up", cyc);
    r_stall = '1;
    for (int p = 1; p < NP; p++) queue_read(p, 8'(8'h40 + p), p * REGION, 127);
    repeat (250) @(negedge clk);
    if (dut.u_rbuf.u_alloc.alloc_shared_ok_q)
      fail("stalled ports left the shared return pool open");
    else n_pass++;

    // Count the accesses port 0 reserves a line for while its RREADY is low
    taken = rd_taken[0];
    queue_read(0, 8'h40, 32'h0, 127);
    for (int t = 0; t < 1500 && (rents.size() != 0 || rt_active); t++) @(negedge clk);
    repeat (50) @(negedge clk);
    taken = rd_taken[0] - taken;
    $display("[%0d] port 0 reserved %0d return lines with the pool closed", cyc, taken);

    // Expect the four quota lines plus one line already emptied into the R output FIFO
    if (taken != 5)
      fail($sformatf("port 0 got %0d return lines with the pool closed, expected 5", taken));
    else n_pass++;
    r_stall = '0;
    drain("return quota", 5000);
    fast = 0;
  endtask

  // Compare a port's completed R bursts with the expected ID order
  task automatic check_done_ids(input string name, input int p, input logic [7:0] exp[$]);
    string got = "", want = "";
    foreach (r_done_ids[p][i]) got = {got, $sformatf(" %0h", r_done_ids[p][i])};
    foreach (exp[i]) want = {want, $sformatf(" %0h", exp[i])};
    if (got != want) fail($sformatf("%s: R bursts completed with IDs%s, expected%s", name, got, want));
    else begin
      n_pass++;
      $display("[%0d] %s: R bursts completed with IDs%s", cyc, name, got);
    end
  endtask

  // A later read with another ID overtakes a read whose data is late, and same-ID order is kept
  task automatic directed_per_id();
    logic [7:0] exp[$];
    fast = 1;
    $display("[%0d] directed: per-ID read return", cyc);
    r_done_ids[0].delete();
    hold_lo = 32'h800;
    hold_hi = 32'h800 + acc_bytes;
    hold_on = 1;
    queue_read(0, 8'h01, 32'h800, 3);
    queue_read(0, 8'h02, 32'h900, 7);
    queue_read(0, 8'h01, 32'ha00, 3);
    queue_read(0, 8'h03, 32'hb10, 2);
    repeat (300) @(negedge clk);
    exp = '{8'h02, 8'h03};
    check_done_ids("held ID 1", 0, exp);
    hold_on = 0;
    drain("per-ID return", 3000);
    exp = '{8'h02, 8'h03, 8'h01, 8'h01};
    check_done_ids("released ID 1", 0, exp);

    // An error burst is never held behind a read of another ID
    r_done_ids[7].delete();
    hold_lo = 7 * REGION;
    hold_hi = 7 * REGION + acc_bytes;
    hold_on = 1;
    queue_read(7, 8'h05, 7 * REGION, 3);
    begin
      ax_t b;
      rd_c r = new;
      r.id = 8'h06;
      r.nbeats = 2;
      r.op = new;
      for (int i = 0; i < 2; i++) begin
        r.data.push_back(128'd0);
        r.lanes.push_back(16'hffff);
        r.resp.push_back(2'd3);
        r.chk.push_back(1'b1);
      end
      rexp[7].push_back(r);
      b.id = 8'h06;
      b.addr = 33'hF900;
      b.len = 8'd1;
      b.size = 3'd4;
      b.burst = 2'd1;
      arq[7].push_back(b);
    end
    repeat (200) @(negedge clk);
    exp = '{8'h06};
    check_done_ids("error burst past a held read", 7, exp);
    hold_on = 0;
    drain("per-ID return, error burst", 3000);
    fast = 0;
  endtask

  // Younger reads of other IDs keep passing a held read, more of them than the burst slots and the
  // ring positions, so both must be freed out of AR order
  task automatic directed_held_oldest();
    int n_young = 40;
    int waited = 0;
    bit held_done = 0;
    fast = 1;
    $display("[%0d] directed: %0d reads pass a held older read", cyc, n_young);
    r_done_ids[0].delete();
    hold_lo = 32'h800;
    hold_hi = 32'h800 + acc_bytes;
    hold_on = 1;
    queue_read(0, 8'h01, 32'h800, 3);
    for (int k = 0; k < n_young; k++) begin
      queue_read(0, 8'(8'h02 + k % 8), 32'h1000 + k * 64, 3);
    end
    while (r_done_ids[0].size() < n_young && waited < 4000) begin
      @(negedge clk);
      waited++;
    end
    foreach (r_done_ids[0][i]) if (r_done_ids[0][i] == 8'h01) held_done = 1;
    if (r_done_ids[0].size() != n_young || held_done)
      fail($sformatf("held oldest read: %0d of %0d younger reads completed in %0d cycles",
                     r_done_ids[0].size(), n_young, waited));
    else begin
      n_pass++;
      $display("[%0d] held oldest read: %0d younger reads completed in %0d cycles", cyc, n_young,
               waited);
    end

    // Release the held read, which must complete last
    hold_on = 0;
    drain("held oldest read", 3000);
    if (r_done_ids[0].size() != n_young + 1 || r_done_ids[0][n_young] != 8'h01)
      fail("released oldest read did not complete last");
    else n_pass++;
    fast = 0;
  endtask

  initial begin
    automatic int seed = 1;
    automatic int nops = 120;
    if ($value$plusargs("seed=%d", seed)) $display("seed %0d", seed);
    void'($urandom(seed));
    if ($value$plusargs("ops=%d", nops)) $display("%0d operations per port", nops);
    for (int a = 0; a < MEM_BYTES; a++) begin
      dram[a] = 8'($urandom);
      ref_mem[a] = dram[a];
    end
    for (int p = 0; p < NP; p++) begin
      awvalid_a[p] = 0;
      wvalid_a[p] = 0;
      arvalid_a[p] = 0;
      bready_a[p] = 1;
      rready_a[p] = 1;
      rcur[p] = null;
      r_first_cyc[p] = -1;
      w_first_cyc[p] = -1;
    end

    $display("[%0d] phase 1: 64 B accesses, start before the controller runs", cyc);
    reset_and_start(1'b1);
    random_phase("phase 1", nops, 3);
    directed_perf();
    directed_per_id();
    directed_held_oldest();
    check_lines("phase 1");

    $display("[%0d] phase 2: 32 B accesses", cyc);
    reset_and_start(1'b0);
    random_phase("phase 2", nops, 2);
    check_lines("phase 2");

    $display("[%0d] phase 3: reset in mid-traffic", cyc);
    reset_and_start(1'b1);
    run_ports(nops);
    repeat (400) @(negedge clk);
    reset_and_start(1'b1);
    random_phase("phase 3", nops / 2, 1);
    check_lines("phase 3");

    $display("[%0d] phase 4: slow memory, long bursts, buffers run full", cyc);
    slow = 1;
    random_phase("phase 4", nops / 3, 0);
    check_lines("phase 4");
    $display("[%0d] shared pool closed: write %0d cycles, read %0d cycles", cyc, pool_closed_w,
             pool_closed_r);
    $display("[%0d] R bursts that passed an older burst of another ID: %0d", cyc, n_r_passed);
    if (n_r_passed == 0) fail("no R burst passed an older one of another ID");
    else n_pass++;
    if (pool_closed_w == 0 || pool_closed_r == 0) fail("shared pools never ran out");
    else n_pass++;

    slow = 0;
    directed_quota();
    check_lines("return quota");

    $display("[%0d] phase 5: read-modify-write fills into the write buffer", cyc);
    rmw_mode = 1;
    reset_and_start(1'b1);
    random_phase("phase 5", nops / 2, 1);
    check_lines("phase 5");
    reset_and_start(1'b0);
    random_phase("phase 5, 32 B", nops / 3, 0);
    check_lines("phase 5, 32 B");
    rmw_mode = 0;
    $display("[%0d] phase 5: %0d fills, %0d fill beats, %0d W slots refused, %0d merge reads stepped aside",
             cyc, n_rmw, n_rmw_beats, n_w_refused, n_mg_stepped);
    if (n_rmw == 0 || n_w_refused == 0 || n_mg_stepped == 0)
      fail("fills never met the W stream or a merge copy");
    else n_pass++;

    $display("%0d passed, %0d failed", n_pass, n_fail);
    if (n_fail != 0) $fatal(1, "tb_axi failed");
    $finish;
  end

  // Watchdog
  initial begin
    #40000000;
    $display("%0d passed, %0d failed", n_pass, n_fail + 1);
    $fatal(1, "tb_axi timed out");
  end

  // Stop a run that no longer makes progress: the cycle watchdog fails the test
  int unsigned wd_cycles = 0;
  int unsigned wd_limit = 80000;
  initial begin
    if ($value$plusargs("max_cycles=%d", wd_limit))
      $display("tb_axi: cycle watchdog at %0d cycles", wd_limit);
  end
  always @(posedge clk) begin
    wd_cycles <= wd_cycles + 1;
    if (wd_cycles == wd_limit) begin
      $display("0 passed, 1 failed");
      $fatal(1, "tb_axi: cycle watchdog expired after %0d cycles", wd_limit);
    end
  end
  final $display("tb_axi: %0d cycles", wd_cycles);

endmodule
