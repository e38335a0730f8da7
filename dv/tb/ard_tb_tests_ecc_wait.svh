// Bounded read waits with ECC on

  typedef struct {
    longint t_ar;
    longint older;
    longint rready_low_at_ar;
    int accesses;
  } wait_read_t;

  bit wait_on;
  int wait_class[NPORT];
  wait_read_t wait_flight[NPORT][256][$];
  wait_read_t wait_current[NPORT];
  bit wait_in_burst[NPORT];
  longint wait_accesses[NPORT];
  longint wait_rready_low[NPORT];

  // Bound parts, cycles of the active set
  longint wait_queue_bound;
  longint wait_be_bound;
  longint wait_ll_bound;

  // Results per class (best-effort, low-latency)
  longint wait_worst[2];
  longint wait_worst_bound[2];
  int wait_reads[2];
  int wait_over;

  // Number of accesses that a read burst is split into
  function automatic int burst_accesses(input longint addr, input int len, input int size, input int burst);
    longint access = cfg_bl32 ? 64 : 32;
    longint bytes = longint'(len + 1) << size;
    longint first;
    longint last;
    if (burst == ARD_AXI_WRAP) return (bytes <= access) ? 1 : int'(bytes / access);
    if (burst == ARD_AXI_FIXED) return 1;
    first = addr & ~((longint'(1) << size) - 1);
    last = first + bytes - 1;
    return int'((last / access) - (addr / access) + 1);
  endfunction

  // Record every read of the checked ports, and check each one's first R beat against its bound
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < NPORT; p++) begin
        for (int i = 0; i < 256; i++) wait_flight[p][i].delete();
        wait_in_burst[p] = 0;
        wait_accesses[p] = 0;
      end
    end else if (wait_on) begin
      for (int p = 0; p < NPORT; p++) begin
        if (!s_rready[p]) wait_rready_low[p]++;
        if (s_arvalid[p] && s_arready[p]) begin
          wait_read_t entry;
          entry.t_ar = cycle;
          entry.older = wait_accesses[p];
          entry.rready_low_at_ar = wait_rready_low[p];
          entry.accesses = burst_accesses(longint'(s_araddr[p*33+:33]), int'(s_arlen[p*8+:8]),
                                          int'(s_arsize[p*3+:3]), int'(s_arburst[p*2+:2]));
          wait_accesses[p] += entry.accesses;
          wait_flight[p][s_arid[p*8+:8]].push_back(entry);
        end
        if (s_rvalid[p] && s_rready[p]) begin
          automatic int id = s_rid[p*8+:8];
          if (!wait_in_burst[p] && wait_flight[p][id].size() > 0) begin
            wait_current[p] = wait_flight[p][id].pop_front();
            wait_in_burst[p] = 1;
            wait_first_beat(p, wait_current[p]);
          end
          if (s_rlast[p] && wait_in_burst[p]) begin
            wait_accesses[p] -= wait_current[p].accesses;
            wait_in_burst[p] = 0;
          end
        end
      end
    end
  end

  // Score the first beat of one read burst
  function automatic void wait_first_beat(input int p, input wait_read_t entry);
    longint latency = cycle - entry.t_ar;
    longint bound;
    int k;
    if (wait_class[p] == ARD_CLASS_RT) return;
    k = (wait_class[p] == ARD_CLASS_LL) ? 1 : 0;
    bound = (k == 1) ? wait_ll_bound : wait_be_bound;
    bound += (entry.older / 4) * wait_queue_bound + 4 * entry.older;
    bound += wait_rready_low[p] - entry.rready_low_at_ar;
    wait_reads[k]++;
    if (latency > wait_worst[k]) begin
      wait_worst[k] = latency;
      wait_worst_bound[k] = bound;
    end
    if (latency > bound) begin
      wait_over++;
      fail($sformatf("port %0d %s read waited %0d cycles from AR to its first R beat, bound %0d (%0d older accesses)",
                     p, k ? "low-latency" : "best-effort", latency, bound, entry.older));
    end
  endfunction

  // Work out the worst waits of the interface specification from the programmed registers. The table's
  // S, the wait of a read once it has its check bytes, is the queue wait Q of the aging bound.
  task automatic wait_start();
    /*verilator no_inline_task*/
    logic [31:0] value;
    longint age;
    longint queued;
    longint scheduled;
    longint write_back;
    longint fill;
    longint hold;
    for (int p = 0; p < NPORT; p++) begin
      apb_read(ARD_REG_QOS_BASE + p * ARD_REG_QOS_STRIDE + ARD_QOS_CFG, value);
      wait_class[p] = value[1:0];
    end

    bound_aging(age, queued, scheduled);
    bound_fill(queued, fill, write_back);
    hold = bound_lookup(queued, fill, write_back);
    wait_queue_bound = queued + fill + 128 * hold;
    wait_be_bound = age + 2 * wait_queue_bound + 16;
    wait_ll_bound = wait_be_bound;
    $display("wait bound terms: AGE %0d, S %0d, T_wb %0d, F %0d, H %0d, W_q %0d", age, queued, write_back, fill,
             hold, wait_queue_bound);
    $display("wait bounds: best-effort %0d, low-latency %0d cycles, classes %0d %0d %0d %0d %0d %0d %0d %0d",
             wait_be_bound, wait_ll_bound, wait_class[0], wait_class[1], wait_class[2], wait_class[3],
             wait_class[4], wait_class[5], wait_class[6], wait_class[7]);
    wait_on = 1;
  endtask

  // Print the worst wait per class beside its bound
  task automatic wait_finish();
    /*verilator no_inline_task*/
    string names[2] = '{"best_effort", "low_latency"};
    wait_on = 0;
    for (int k = 0; k < 2; k++) begin
      $display("%s reads %0d, worst wait %0d cycles to the first beat, bound of that read %0d", names[k],
               wait_reads[k], wait_worst[k], wait_worst_bound[k]);
      if (wait_reads[k] > 0)
        figure($sformatf("%s_worst_wait", names[k]), wait_worst[k], "cycles", "<=", wait_worst_bound[k]);
    end
    check(wait_reads[0] + wait_reads[1] > 0, "best-effort or low-latency reads measured");
  endtask

  // Give every port one class. The worst waits hold only while no real-time read is late.
  task automatic wait_set_class(input int class_of_all);
    /*verilator no_inline_task*/
    for (int p = 0; p < NPORT; p++)
      apb_write(ARD_REG_QOS_BASE + p * ARD_REG_QOS_STRIDE + ARD_QOS_CFG, class_of_all);
  endtask
