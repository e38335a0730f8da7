// Transaction-level reference model

package ard_tb_ref_model;

  timeunit 1ps; timeprecision 1ps;

  // Legal values of every written byte, one bit per value; an absent byte may hold anything
  bit [255:0] mem[longint];

  // Write records, live from the AW handshake until no open read or write can overlap them
  longint w_lo[int];
  longint w_hi[int];
  longint w_aw_t[int];
  longint w_b_t[int];
  byte unsigned w_byte[longint];
  int w_live[$];
  int w_next;

  // Open reads with the legal values that their AR handshake saw
  longint r_lo[int];
  longint r_ar_t[int];
  bit [255:0] r_snap[longint];
  int r_next;
  int commits;

  // ECC word states, keyed by word address (byte address / 8); an absent word is clean
  localparam int ECC_CLEAN = 0;
  localparam int ECC_CORRECTABLE = 1;
  localparam int ECC_BAD = 2;
  localparam int ECC_EITHER = 3;
  localparam int RESP_EITHER = -1;
  bit ecc_on;
  bit ecc_sub_word_poison;
  longint ecc_access_bytes = 64;
  int ecc_word[longint];

  // ECC word states that each open read saw at its AR handshake, keyed by read and word offset
  int r_ecc[longint];

  function automatic longint ecc_key(input int h, input longint a);
    return (longint'(h) << 24) + (a - r_lo[h]) + 64;
  endfunction

  function automatic longint key(input int h, input longint lo, input longint a);
    return (longint'(h) << 16) | (a - lo);
  endfunction

  function automatic void reset();
    mem.delete();
    w_lo.delete();
    w_hi.delete();
    w_aw_t.delete();
    w_b_t.delete();
    w_byte.delete();
    w_live.delete();
    r_lo.delete();
    r_ar_t.delete();
    r_snap.delete();
    r_ecc.delete();
    ecc_word.delete();
  endfunction

  // Open a write record at its AW handshake
  function automatic int wr_begin(input longint t, input longint lo, input longint hi);
    int h = w_next++;
    w_lo[h]   = lo;
    w_hi[h]   = hi;
    w_aw_t[h] = t;
    w_b_t[h]  = -1;
    w_live.push_back(h);
    return h;
  endfunction

  // Give a byte the value that a test placed in the device model
  function automatic void preload(input longint a, input byte unsigned v);
    mem[a] = '0;
    mem[a][v] = 1'b1;
  endfunction

  function automatic void wr_byte(input int h, input longint a, input byte unsigned v);
    w_byte[key(h, w_lo[h], a)] = v;
  endfunction

  // Make a write the required value of its bytes at its B response
  function automatic void wr_commit(input int h, input longint t);
    int near[$];
    longint k;
    bit [255:0] legal;
    w_b_t[h] = t;

    // Collect writes that completed while this one was outstanding
    foreach (w_live[i]) begin
      int x = w_live[i];
      if (x != h && w_b_t[x] >= w_aw_t[h] && w_lo[x] <= w_hi[h] && w_hi[x] >= w_lo[h])
        near.push_back(x);
    end

    for (longint a = w_lo[h]; a <= w_hi[h]; a++) begin
      k = key(h, w_lo[h], a);
      if (w_byte.exists(k)) begin
        legal = '0;
        legal[w_byte[k]] = 1'b1;
        foreach (near[i]) begin
          longint kx = key(near[i], w_lo[near[i]], a);
          if (a >= w_lo[near[i]] && a <= w_hi[near[i]] && w_byte.exists(kx))
            legal[w_byte[kx]] = 1'b1;
        end
        mem[a] = legal;
      end
    end

    if (ecc_on) ecc_commit(h);
    commits++;
    if (commits % 64 == 0) prune();
  endfunction

  // Tell whether a write that completed while h was outstanding covers part of one word. The two may
  // reach the DRAM in either order, so the word may end poisoned although h covers it whole.
  function automatic bit ecc_poisoned_near(input int h, input longint word_addr);
    foreach (w_live[i]) begin
      int x = w_live[i];
      int written = 0;
      if (x == h || w_b_t[x] < w_aw_t[h]) continue;
      if (w_hi[x] < word_addr || w_lo[x] > word_addr + 7) continue;
      for (longint a = word_addr; a < word_addr + 8; a++)
      if (a >= w_lo[x] && a <= w_hi[x] && w_byte.exists(key(x, w_lo[x], a))) written++;
      if (written > 0 && written < 8) return 1;
    end
    return 0;
  endfunction

  // Update word states for a write at its B response. A word that the write covers whole is clean.
  // An access with a partly written word is read, corrected and rewritten whole, which clears every
  // correctable word of it and keeps every uncorrectable one poisoned. Where a sub-word write poisons its
  // word instead, the word may read either way afterwards, because a merge in the queue can complete it.
  function automatic void ecc_commit(input int h);
    longint first_word = w_lo[h] >> 3;
    longint last_word = w_hi[h] >> 3;
    longint acc_words = ecc_access_bytes >> 3;
    bit rmw_access[longint];
    for (longint w = first_word; w <= last_word; w++) begin
      int written = 0;
      for (longint a = w * 8; a < w * 8 + 8; a++)
      if (a >= w_lo[h] && a <= w_hi[h] && w_byte.exists(key(h, w_lo[h], a))) written++;
      if (written == 8 && ecc_sub_word_poison && ecc_poisoned_near(h, w * 8)) begin
        ecc_word[w] = ECC_EITHER;
      end else if (written == 8) begin
        if (ecc_word.exists(w)) ecc_word.delete(w);
      end else if (written > 0 && ecc_sub_word_poison) begin
        ecc_word[w] = ECC_EITHER;
      end else if (written > 0) begin
        rmw_access[w/acc_words] = 1;
      end
    end
    foreach (rmw_access[acc]) begin
      for (longint w = acc * acc_words; w < (acc + 1) * acc_words; w++)
      if (ecc_word.exists(w) && ecc_word[w] == ECC_CORRECTABLE) ecc_word.delete(w);
    end
  endfunction

  function automatic void ecc_set(input longint byte_addr, input int state);
    if (state == ECC_CLEAN) begin
      if (ecc_word.exists(byte_addr >> 3)) ecc_word.delete(byte_addr >> 3);
    end else begin
      ecc_word[byte_addr>>3] = state;
    end
  endfunction

  function automatic int ecc_get(input longint byte_addr);
    return ecc_word.exists(byte_addr >> 3) ? ecc_word[byte_addr>>3] : ECC_CLEAN;
  endfunction

  // Tell whether a write still open at the read's AR can change the state of one word. Its B may come
  // after the read's data, while the read already sees its data, which a sub-word write poisons.
  function automatic bit ecc_in_flight(input int h, input longint word_addr, input int state);
    foreach (w_live[i]) begin
      int x = w_live[i];
      int written = 0;
      if (w_hi[x] < word_addr || w_lo[x] > word_addr + 7) continue;
      if (w_b_t[x] >= 0 && w_b_t[x] < r_ar_t[h]) continue;
      for (longint a = word_addr; a < word_addr + 8; a++)
      if (a >= w_lo[x] && a <= w_hi[x] && w_byte.exists(key(x, w_lo[x], a))) written++;
      if (written > 0 && written < 8 && ecc_sub_word_poison) return 1;
      if (written == 8 && state != ECC_CLEAN) return 1;
    end
    return 0;
  endfunction

  // Expected RRESP of one beat: SLVERR when a word in its lanes is uncorrectable, either response when
  // such a word only shares the 16-byte beat, OKAY otherwise
  function automatic int ecc_beat_resp(input int h, input longint base, input int lo_lane,
                                       input int hi_lane);
    int resp = 0;
    if (!ecc_on) return 0;
    for (int half = 0; half < 2; half++) begin
      int state = ecc_get(base + half * 8);
      longint k = ecc_key(h, base + half * 8);
      int state_ar = r_ecc.exists(k) ? r_ecc[k] : ECC_CLEAN;
      bit in_lanes = (hi_lane >= half * 8) && (lo_lane <= half * 8 + 7);

      // A write between the AR handshake and now may or may not be seen by the read
      if (state_ar != state) state = ECC_EITHER;
      if (ecc_in_flight(h, base + half * 8, state)) state = ECC_EITHER;
      if (state == ECC_BAD && in_lanes) return 2;
      if (state == ECC_BAD || state == ECC_EITHER) resp = RESP_EITHER;
    end
    return resp;
  endfunction

  // Drop a write that ended in an error response
  function automatic void wr_drop(input int h);
    w_b_t[h] = 0;
    w_hi[h]  = w_lo[h] - 1;
  endfunction

  // Forget writes that no open read or write can still overlap
  function automatic void prune();
    longint horizon = 64'h7fff_ffff_ffff_ffff;
    int keep[$];
    foreach (r_ar_t[h]) if (r_ar_t[h] < horizon) horizon = r_ar_t[h];
    foreach (w_live[i])
    if (w_b_t[w_live[i]] < 0 && w_aw_t[w_live[i]] < horizon) horizon = w_aw_t[w_live[i]];
    foreach (w_live[i]) begin
      int x = w_live[i];
      if (w_b_t[x] >= 0 && w_b_t[x] < horizon) begin
        for (longint a = w_lo[x]; a <= w_hi[x]; a++) begin
          longint k = key(x, w_lo[x], a);
          if (w_byte.exists(k)) w_byte.delete(k);
        end
        w_lo.delete(x);
        w_hi.delete(x);
        w_aw_t.delete(x);
        w_b_t.delete(x);
      end else begin
        keep.push_back(x);
      end
    end
    w_live = keep;
  endfunction

  // Open a read at its AR handshake and record what its bytes may hold
  function automatic int rd_begin(input longint t, input longint lo);
    int h = r_next++;
    r_lo[h]   = lo;
    r_ar_t[h] = t;
    return h;
  endfunction

  // With absent_zero set, a never-written byte must read as zero
  bit absent_zero;


  function automatic void rd_snap(input int h, input longint a);
    bit [255:0] zero_only = 256'd1;
    if (mem.exists(a)) r_snap[key(h, r_lo[h], a)] = mem[a];
    else if (absent_zero) r_snap[key(h, r_lo[h], a)] = zero_only;
    if (ecc_on && ecc_word.exists(a >> 3)) r_ecc[ecc_key(h, a&~longint'(7))] = ecc_word[a>>3];
  endfunction

  // Check the bytes of one R beat on lanes lo_lane..hi_lane at byte address base; t is the beat's cycle
  function automatic int rd_check_beat(input int h, input longint base, input int lo_lane,
                                       input int hi_lane, input bit [127:0] data, input longint t,
                                       output string why);
    int near[$];
    int bad = 0;
    longint lo = base + lo_lane;
    longint hi = base + hi_lane;
    why = "";

    // Collect writes that overlap the read in time and address
    foreach (w_live[i]) begin
      int x = w_live[i];
      if (w_lo[x] <= hi && w_hi[x] >= lo && w_aw_t[x] <= t && (w_b_t[x] < 0 || w_b_t[x] >= r_ar_t[h]))
        near.push_back(x);
    end

    for (int lane = lo_lane; lane <= hi_lane; lane++) begin
      longint a = base + lane;
      longint k = key(h, r_lo[h], a);
      byte unsigned v = data[lane*8+:8];
      bit [255:0] legal;
      if (!r_snap.exists(k)) continue;
      legal = r_snap[k];
      foreach (near[i]) begin
        longint kx = key(near[i], w_lo[near[i]], a);
        if (a >= w_lo[near[i]] && a <= w_hi[near[i]] && w_byte.exists(kx)) legal[w_byte[kx]] = 1'b1;
      end
      if (!legal[v]) begin
        bad++;
        if (bad == 1) begin
          why = $sformatf("byte 0x%0h read 0x%02h, legal:", a, v);
          for (int i = 0; i < 256; i++) if (legal[i]) why = {why, $sformatf(" %02h", i)};
        end
      end
    end
    return bad;
  endfunction

  function automatic void rd_end(input int h, input longint lo, input longint hi);
    for (longint a = lo; a <= hi; a++) begin
      longint k = key(h, r_lo[h], a);
      if (r_snap.exists(k)) r_snap.delete(k);
    end
    for (longint a = (lo & ~longint'(15)) - 16; a <= hi + 16; a += 8)
    if (r_ecc.exists(ecc_key(h, a))) r_ecc.delete(ecc_key(h, a));
    r_lo.delete(h);
    r_ar_t.delete(h);
  endfunction

endpackage
