// Testbench shared state

package ard_tb_pkg;

  timeunit 1ps; timeprecision 1ps;

  localparam int NPORT = 8;

  // Cycle count, advanced on every rising clock edge
  longint cycle;

  // Check tallies
  int checks_passed;
  int checks_failed;

  function automatic void pass();
    checks_passed++;
  endfunction

  function automatic void fail(input string msg);
    checks_failed++;
    if (checks_failed <= 50) $display("ERROR cycle %0d: %s", cycle, msg);
    if (checks_failed == 50) $display("ERROR further errors are counted but not printed");
  endfunction

  function automatic void check(input bit ok, input string msg);
    if (ok) pass();
    else fail(msg);
  endfunction

  // Per-port commands posted by the tests
  typedef struct packed {
    longint addr;
    int len;
    int size;
    int burst;
    int id;
    int resp;
    bit wr;
    int strb_pct;
  } cmd_t;

  cmd_t cmdq[NPORT][$];

  // Strobe patterns that a write command can ask for in place of a percentage of lanes
  localparam int STRB_WORDS = -1;
  localparam int STRB_BYTE = -2;

  // Per-port state shared with the masters
  int outstanding[NPORT];
  int max_outstanding[NPORT];
  int aw_delay_max[NPORT];
  int w_delay_max[NPORT];
  int ar_delay_max[NPORT];
  int b_ready_pct[NPORT];
  int r_ready_pct[NPORT];
  bit allow_slverr[NPORT];
  int slverr_beats[NPORT];
  int ecc_slverr_beats[NPORT];
  int reads_done[NPORT];
  int writes_done[NPORT];
  int lat_max[NPORT];
  longint lat_sum[NPORT];
  int lat_count[NPORT];
  int lat_last[NPORT];
  int lat_hist[NPORT][32];

  // Write waits, AW handshake to B, with an optional bound per port (0 leaves it unchecked)
  int wr_wait_max[NPORT];
  int wr_wait_count[NPORT];
  int wr_wait_over[NPORT];
  int wr_wait_bound[NPORT];
  bit flush_req[NPORT];

  // Set the knobs of one port
  function automatic void set_knobs(input int p, input int aw, input int w, input int ar,
                                    input int bpct, input int rpct, input int max_out);
    aw_delay_max[p] = aw;
    w_delay_max[p] = w;
    ar_delay_max[p] = ar;
    b_ready_pct[p] = bpct;
    r_ready_pct[p] = rpct;
    max_outstanding[p] = max_out;
  endfunction

  function automatic void clear_latency();
    for (int p = 0; p < NPORT; p++) begin
      lat_max[p]   = 0;
      lat_sum[p]   = 0;
      lat_count[p] = 0;
      for (int b = 0; b < 32; b++) lat_hist[p][b] = 0;
      wr_wait_max[p] = 0;
      wr_wait_count[p] = 0;
      wr_wait_over[p] = 0;
    end
  endfunction

  function automatic cmd_t make_cmd(input bit wr, input longint addr, input int len, input int size,
                                    input int burst, input int id, input int resp,
                                    input int strb_pct);
    cmd_t c;
    c.addr = addr;
    c.len = len;
    c.size = size;
    c.burst = burst;
    c.id = id;
    c.resp = resp;
    c.wr = wr;
    c.strb_pct = strb_pct;
    return c;
  endfunction

  // Address of beat n of a burst, as the AXI specification computes it
  function automatic longint beat_addr(input longint start, input int size, input int len,
                                       input int burst, input int n);
    longint nbytes = longint'(1) << size;
    longint aligned = (start / nbytes) * nbytes;
    longint span = nbytes * (len + 1);
    longint wrap_lo;
    longint a;
    if (burst == 0) return start;
    if (n == 0) return start;
    a = aligned + nbytes * n;
    if (burst == 2) begin
      wrap_lo = (start / span) * span;
      if (a >= wrap_lo + span) a -= span;
    end
    return a;
  endfunction

  // Byte lanes of beat n, low and high
  function automatic void beat_lanes(input longint start, input int size, input int len,
                                     input int burst, input int n, output int lo, output int hi);
    longint nbytes = longint'(1) << size;
    longint a = beat_addr(start, size, len, burst, n);
    longint aligned = (a / nbytes) * nbytes;
    lo = int'(a % 16);
    hi = int'((aligned + nbytes - 1) % 16);
  endfunction

endpackage
