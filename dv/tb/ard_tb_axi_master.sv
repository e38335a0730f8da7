// AXI4 master bus-functional model

module ard_tb_axi_master #(
    parameter int PORT = 0
) (
    input  logic         clk,
    input  logic         rst_n,
    output logic         awvalid,
    input  logic         awready,
    output logic [  7:0] awid,
    output logic [ 32:0] awaddr,
    output logic [  7:0] awlen,
    output logic [  2:0] awsize,
    output logic [  1:0] awburst,
    output logic         wvalid,
    input  logic         wready,
    output logic [127:0] wdata,
    output logic [ 15:0] wstrb,
    output logic         wlast,
    input  logic         bvalid,
    output logic         bready,
    input  logic [  7:0] bid,
    input  logic [  1:0] bresp,
    output logic         arvalid,
    input  logic         arready,
    output logic [  7:0] arid,
    output logic [ 32:0] araddr,
    output logic [  7:0] arlen,
    output logic [  2:0] arsize,
    output logic [  1:0] arburst,
    input  logic         rvalid,
    output logic         rready,
    input  logic [  7:0] rid,
    input  logic [127:0] rdata,
    input  logic [  1:0] rresp,
    input  logic         rlast
);

  timeunit 1ps; timeprecision 1ps;

  import ard_tb_pkg::*;

  localparam int NSLOT = 256;

  // Transaction slots
  cmd_t slot_cmd[NSLOT];
  int slot_handle[NSLOT];
  longint slot_lo[NSLOT];
  longint slot_hi[NSLOT];
  longint slot_ar_t[NSLOT];
  longint slot_aw_t[NSLOT];
  int slot_beat[NSLOT];
  bit slot_wdone[NSLOT];
  bit [127:0] slot_wdata[int];
  bit [15:0] slot_wstrb[int];
  int free_slots[$];
  int awq[$];
  int wq[$];
  int arq[$];
  int rd_order[256][$];
  int wr_order[256][$];

  // Driver state
  bit aw_busy;
  int aw_slot;
  int aw_wait;
  bit w_busy;
  int w_slot;
  int w_beat;
  int w_wait;
  bit ar_busy;
  int ar_slot;
  int ar_wait;

  // Captured responses, handled at the falling edge
  bit b_seen;
  bit [7:0] b_id_seen;
  bit [1:0] b_resp_seen;
  bit r_seen;
  bit [7:0] r_id_seen;
  bit [127:0] r_data_seen;
  bit [1:0] r_resp_seen;
  bit r_last_seen;
  longint resp_t;

  int seed;
  bit trace;

  function automatic int pick_delay(input int max_delay);
    if (max_delay <= 0) return 0;
    if ($urandom_range(1) == 0) return 0;
    return $urandom_range(max_delay);
  endfunction

  // Forget every transaction, as a reset of the controller does
  function automatic void flush();
    free_slots.delete();
    for (int i = 0; i < NSLOT; i++) free_slots.push_back(i);
    awq.delete();
    wq.delete();
    arq.delete();
    for (int i = 0; i < 256; i++) begin
      rd_order[i].delete();
      wr_order[i].delete();
    end
    slot_wdata.delete();
    slot_wstrb.delete();
    cmdq[PORT].delete();
    outstanding[PORT] = 0;
    aw_busy = 0;
    w_busy = 0;
    ar_busy = 0;
    aw_wait = 0;
    w_wait = 0;
    ar_wait = 0;
  endfunction

  // Compute the byte range that a burst touches
  function automatic void burst_range(input cmd_t c, output longint lo, output longint hi);
    longint nbytes = longint'(1) << c.size;
    longint aligned = (c.addr / nbytes) * nbytes;
    longint span = nbytes * (c.len + 1);
    if (c.burst == 0) begin
      lo = c.addr;
      hi = aligned + nbytes - 1;
    end else if (c.burst == 2) begin
      lo = (c.addr / span) * span;
      hi = lo + span - 1;
    end else begin
      lo = c.addr;
      hi = aligned + span - 1;
    end
  endfunction

  // Accept a posted command into a slot
  function automatic void accept(input cmd_t c);
    int s = free_slots.pop_front();
    int lo_lane;
    int hi_lane;
    slot_cmd[s]   = c;
    slot_beat[s]  = 0;
    slot_wdone[s] = 0;
    burst_range(c, slot_lo[s], slot_hi[s]);
    outstanding[PORT]++;
    if (c.wr) begin
      for (int n = 0; n <= c.len; n++) begin
        bit [15:0] strb = '0;
        beat_lanes(c.addr, c.size, c.len, c.burst, n, lo_lane, hi_lane);

        // Write whole 64-bit words, at least one, or one byte of the beat, or lanes at random
        if (c.strb_pct == STRB_WORDS) begin
          bit [1:0] words = 2'($urandom_range(1, 3));
          if (lo_lane / 8 == hi_lane / 8) words = 2'b11;
          for (int lane = lo_lane; lane <= hi_lane; lane++) strb[lane] = words[lane/8];
        end else if (c.strb_pct == STRB_BYTE) begin
          strb[$urandom_range(hi_lane, lo_lane)] = 1'b1;
        end else begin
          for (int lane = lo_lane; lane <= hi_lane; lane++)
          if ($urandom_range(99) < c.strb_pct) strb[lane] = 1'b1;
        end
        slot_wdata[s*256+n] = {$urandom, $urandom, $urandom, $urandom};
        slot_wstrb[s*256+n] = strb;
      end
      awq.push_back(s);
      wq.push_back(s);
    end else begin
      arq.push_back(s);
    end
  endfunction

  function automatic void release_slot(input int s);
    if (slot_cmd[s].wr)
      for (int n = 0; n <= slot_cmd[s].len; n++) begin
        slot_wdata.delete(s * 256 + n);
        slot_wstrb.delete(s * 256 + n);
      end
    free_slots.push_back(s);
    outstanding[PORT]--;
  endfunction

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed * 16 + PORT + 1));
    trace = $test$plusargs("axi_trace");
    flush();
    max_outstanding[PORT] = 8;
    b_ready_pct[PORT] = 100;
    r_ready_pct[PORT] = 100;
    awvalid = 0;
    wvalid = 0;
    arvalid = 0;
    bready = 0;
    rready = 0;
    awid = '0;
    awaddr = '0;
    awlen = '0;
    awsize = '0;
    awburst = '0;
    wdata = '0;
    wstrb = '0;
    wlast = 0;
    arid = '0;
    araddr = '0;
    arlen = '0;
    arsize = '0;
    arburst = '0;
  end

  // Drive the request channels and observe handshakes
  always @(posedge clk) begin
    if (!rst_n || flush_req[PORT]) begin
      flush();
      flush_req[PORT] = 0;
      awvalid <= 0;
      wvalid  <= 0;
      arvalid <= 0;
      bready  <= 0;
      rready  <= 0;
      b_seen = 0;
      r_seen = 0;
    end else begin
      // Take new commands while slots are free
      while (cmdq[PORT].size() > 0 && outstanding[PORT] < max_outstanding[PORT] && free_slots.size() > 0)
      accept(cmdq[PORT].pop_front());

      // Record AW handshake
      if (aw_busy && awvalid && awready) begin
        automatic cmd_t c = slot_cmd[aw_slot];
        aw_busy = 0;
        wr_order[c.id].push_back(aw_slot);
        slot_aw_t[aw_slot] = cycle;
        if (trace)
          $display(
              "AXI cycle %0d port %0d AW 0x%0h len %0d size %0d burst %0d id %0d",
              cycle,
              PORT,
              c.addr,
              c.len,
              c.size,
              c.burst,
              c.id
          );
        slot_handle[aw_slot] = -1;
        if (c.resp == 0) begin
          automatic int h = ard_tb_ref_model::wr_begin(cycle, slot_lo[aw_slot], slot_hi[aw_slot]);
          int lo_lane;
          int hi_lane;
          slot_handle[aw_slot] = h;
          for (int n = 0; n <= c.len; n++) begin
            automatic longint a = beat_addr(c.addr, c.size, c.len, c.burst, n);
            automatic longint base = a - (a % 16);
            automatic bit [127:0] d = slot_wdata[aw_slot*256+n];
            automatic bit [15:0] st = slot_wstrb[aw_slot*256+n];
            beat_lanes(c.addr, c.size, c.len, c.burst, n, lo_lane, hi_lane);
            for (int lane = lo_lane; lane <= hi_lane; lane++)
            if (st[lane]) ard_tb_ref_model::wr_byte(h, base + lane, d[lane*8+:8]);
          end
        end
      end

      // Record AR handshake
      if (ar_busy && arvalid && arready) begin
        automatic cmd_t c = slot_cmd[ar_slot];
        ar_busy = 0;
        rd_order[c.id].push_back(ar_slot);
        if (trace)
          $display(
              "AXI cycle %0d port %0d AR 0x%0h len %0d size %0d burst %0d id %0d",
              cycle,
              PORT,
              c.addr,
              c.len,
              c.size,
              c.burst,
              c.id
          );
        slot_ar_t[ar_slot]   = cycle;
        slot_handle[ar_slot] = ard_tb_ref_model::rd_begin(cycle, slot_lo[ar_slot]);
        if (c.resp == 0)
          for (longint a = slot_lo[ar_slot]; a <= slot_hi[ar_slot]; a++)
          ard_tb_ref_model::rd_snap(slot_handle[ar_slot], a);
      end

      // Record W handshake
      if (w_busy && wvalid && wready) begin
        w_beat++;
        if (w_beat > slot_cmd[w_slot].len) begin
          w_busy = 0;
          slot_wdone[w_slot] = 1;
        end
        w_wait = pick_delay(w_delay_max[PORT]);
      end

      // Capture B and R for the falling edge
      b_seen = bvalid && bready;
      b_id_seen = bid;
      b_resp_seen = bresp;
      r_seen = rvalid && rready;
      r_id_seen = rid;
      r_data_seen = rdata;
      r_resp_seen = rresp;
      r_last_seen = rlast;
      resp_t = cycle;

      // Present the next AW
      if (!aw_busy) begin
        if (aw_wait > 0) aw_wait--;
        else if (awq.size() > 0) begin
          cmd_t c;
          aw_slot = awq.pop_front();
          c = slot_cmd[aw_slot];
          awid <= c.id[7:0];
          awaddr <= c.addr[32:0];
          awlen <= c.len[7:0];
          awsize <= c.size[2:0];
          awburst <= c.burst[1:0];
          aw_busy = 1;
          aw_wait = pick_delay(aw_delay_max[PORT]);
        end
      end
      awvalid <= aw_busy;

      // Present the next W beat
      if (!w_busy && wq.size() > 0) begin
        w_slot = wq.pop_front();
        w_beat = 0;
        w_busy = 1;
      end
      if (w_busy && w_wait > 0) begin
        w_wait--;
        wvalid <= 0;
      end else if (w_busy) begin
        wvalid <= 1;
        wdata  <= slot_wdata[w_slot*256+w_beat];
        wstrb  <= slot_wstrb[w_slot*256+w_beat];
        wlast  <= (w_beat == slot_cmd[w_slot].len);
      end else begin
        wvalid <= 0;
      end

      // Present the next AR
      if (!ar_busy) begin
        if (ar_wait > 0) ar_wait--;
        else if (arq.size() > 0) begin
          cmd_t c;
          ar_slot = arq.pop_front();
          c = slot_cmd[ar_slot];
          arid <= c.id[7:0];
          araddr <= c.addr[32:0];
          arlen <= c.len[7:0];
          arsize <= c.size[2:0];
          arburst <= c.burst[1:0];
          ar_busy = 1;
          ar_wait = pick_delay(ar_delay_max[PORT]);
        end
      end
      arvalid <= ar_busy;

      // Toggle the response readies
      bready  <= ($urandom_range(99) < b_ready_pct[PORT]);
      rready  <= ($urandom_range(99) < r_ready_pct[PORT]);
    end
  end

  // Check responses after every request of the same edge was recorded
  always @(negedge clk) begin
    if (rst_n && b_seen) begin
      b_seen = 0;
      if (wr_order[b_id_seen].size() == 0)
        fail($sformatf("port %0d B with ID %0d was never requested", PORT, b_id_seen));
      else begin
        automatic int   s = wr_order[b_id_seen].pop_front();
        automatic cmd_t c = slot_cmd[s];
        check(slot_wdone[s], $sformatf(
              "port %0d write 0x%0h ID %0d B before its last W beat", PORT, c.addr, c.id));
        check(b_resp_seen == c.resp[1:0], $sformatf(
              "port %0d write 0x%0h ID %0d BRESP %0d, expected %0d",
              PORT,
              c.addr,
              c.id,
              b_resp_seen,
              c.resp
              ));
        if (slot_handle[s] >= 0) begin
          if (b_resp_seen == 2'd0) ard_tb_ref_model::wr_commit(slot_handle[s], resp_t);
          else ard_tb_ref_model::wr_drop(slot_handle[s]);
        end
        writes_done[PORT]++;

        // Measure the write wait and hold it to the port's bound
        begin
          automatic int wait_cycles = int'(resp_t - slot_aw_t[s]);
          if (wait_cycles > wr_wait_max[PORT]) wr_wait_max[PORT] = wait_cycles;
          wr_wait_count[PORT]++;
          if (wr_wait_bound[PORT] > 0 && wait_cycles > wr_wait_bound[PORT]) begin
            wr_wait_over[PORT]++;
            fail($sformatf("port %0d write 0x%0h ID %0d waited %0d cycles from AW to B, bound %0d", PORT,
                           c.addr, c.id, wait_cycles, wr_wait_bound[PORT]));
          end
        end
        if (trace)
          $display(
              "AXI cycle %0d port %0d B 0x%0h id %0d resp %0d",
              resp_t,
              PORT,
              c.addr,
              c.id,
              b_resp_seen
          );
        release_slot(s);
      end
    end

    if (rst_n && r_seen) begin
      r_seen = 0;
      if (rd_order[r_id_seen].size() == 0)
        fail($sformatf("port %0d R with ID %0d was never requested", PORT, r_id_seen));
      else begin
        automatic int s = rd_order[r_id_seen][0];
        automatic cmd_t c = slot_cmd[s];
        automatic int n = slot_beat[s];
        bit resp_ok;

        // Measure the read latency on the first beat
        if (n == 0) begin
          automatic int lat = int'(resp_t - slot_ar_t[s]);
          if (lat > lat_max[PORT]) lat_max[PORT] = lat;
          lat_sum[PORT] += lat;
          lat_count[PORT]++;
          lat_last[PORT] = lat;
          lat_hist[PORT][(lat/8>31)?31 : lat/8]++;
        end

        // Check response, then data of an OKAY beat; with ECC on a good read expects SLVERR on beats
        // that carry an uncorrectable word
        resp_ok = (r_resp_seen == c.resp[1:0]) || (allow_slverr[PORT] && r_resp_seen == 2'd2);
        if (ard_tb_ref_model::ecc_on && c.resp == 0) begin
          int ecc_lo;
          int ecc_hi;
          int ecc_resp;
          automatic longint ecc_a = beat_addr(c.addr, c.size, c.len, c.burst, n);
          beat_lanes(c.addr, c.size, c.len, c.burst, n, ecc_lo, ecc_hi);
          ecc_resp = ard_tb_ref_model::ecc_beat_resp(slot_handle[s], ecc_a - (ecc_a % 16), ecc_lo,
                                                     ecc_hi);
          if (ecc_resp == ard_tb_ref_model::RESP_EITHER)
            resp_ok = (r_resp_seen == 2'd0) || (r_resp_seen == 2'd2);
          else if (ecc_resp == 2) resp_ok = (r_resp_seen == 2'd2);
          if (r_resp_seen == 2'd2 && ecc_resp != 0) ecc_slverr_beats[PORT]++;
        end
        check(resp_ok, $sformatf(
              "port %0d read 0x%0h ID %0d beat %0d RRESP %0d, expected %0d",
              PORT,
              c.addr,
              c.id,
              n,
              r_resp_seen,
              c.resp
              ));
        if (r_resp_seen == 2'd2 && c.resp == 0) slverr_beats[PORT]++;
        if (r_resp_seen == 2'd0 && c.resp == 0) begin
          string why;
          int lo_lane;
          int hi_lane;
          int bad;
          automatic longint a = beat_addr(c.addr, c.size, c.len, c.burst, n);
          beat_lanes(c.addr, c.size, c.len, c.burst, n, lo_lane, hi_lane);
          bad = ard_tb_ref_model::rd_check_beat(slot_handle[s], a - (a % 16), lo_lane, hi_lane,
                                                r_data_seen, resp_t, why);
          check(bad == 0, $sformatf(
                "port %0d read 0x%0h ID %0d beat %0d: %0d bad bytes, %s",
                PORT,
                c.addr,
                c.id,
                n,
                bad,
                why
                ));
        end

        // Close the burst at its last beat
        check(r_last_seen == (n == c.len), $sformatf(
              "port %0d read 0x%0h ID %0d beat %0d RLAST %0d, len %0d",
              PORT,
              c.addr,
              c.id,
              n,
              r_last_seen,
              c.len
              ));
        slot_beat[s] = n + 1;
        if (r_last_seen || n == c.len) begin
          void'(rd_order[r_id_seen].pop_front());
          ard_tb_ref_model::rd_end(slot_handle[s], slot_lo[s], slot_hi[s]);
          reads_done[PORT]++;
          release_slot(s);
        end
      end
    end
  end

  // Hold request payloads until accepted
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      {awid, awaddr, awlen, awsize, awburst}
  ))
  else fail($sformatf("port %0d AW dropped or changed before AWREADY", PORT));
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      {wdata, wstrb, wlast}
  ))
  else fail($sformatf("port %0d W dropped or changed before WREADY", PORT));
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      {arid, araddr, arlen, arsize, arburst}
  ))
  else fail($sformatf("port %0d AR dropped or changed before ARREADY", PORT));

  // Hold response payloads until accepted
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable(
      {bid, bresp}
  ))
  else fail($sformatf("port %0d B dropped or changed before BREADY", PORT));
  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid && $stable(
      {rid, rdata, rresp, rlast}
  ))
  else fail($sformatf("port %0d R dropped or changed before RREADY", PORT));

  // Keep responses known
  a_b_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      bvalid
  ) && (bvalid -> !$isunknown(
      {bid, bresp}
  )))
  else fail($sformatf("port %0d B unknown", PORT));
  a_r_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      rvalid
  ) && (rvalid -> !$isunknown(
      {rid, rresp, rlast}
  )))
  else fail($sformatf("port %0d R unknown", PORT));
  a_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({awready, wready, arready}))
  else fail($sformatf("port %0d ready unknown", PORT));

endmodule
