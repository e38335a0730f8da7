Ardara-DDRC design review
=========================

The architecture was reviewed before design work began by reviewers who had no part in it and were given
only the requirements and the plan. They worked concrete cases through the plan and reported only faults they
could show. A second review of the plan followed with the same rules. Every fault below was fixed in the plan,
and the specification states the resulting rule. The last column names the regression case that covers the
row, or says that no such case exists yet.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 38 8 26 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - ECC on, a sub-word write locks itself and issues its RMW fill. The fill is younger than the write, so it
       waits for the write under RAW, and the write waits for the fill. Every partial write deadlocks.
     - High
     - An RMW fill is ordered as if inserted just before its parent, so its search skips the parent.
     - ``top_ecc_partial_read_wait``, message model of ``make model``
   * - 2
     - Valid and dirty bits per 8-byte group of check bytes. A word write to an uncached ECC line marks seven
       stale check bytes valid, and a later read of another word decodes with them.
     - High
     - Valid and dirty bits per check byte, that is per 64-bit data word. Fills and write-backs merge under
       them.
     - ``top_ecc_word_valid``, ``unit_ecc_cache``
   * - 3
     - A merge copy is not locked. An entry is picked before the merged bytes land, so the WR sends stale
       bytes after the merging write got its B. A forward reads a line that a covering write frees in the
       same cycle.
     - High
     - Lock from the merge decision to the last copied beat. Merge, forward and pick on one entry resolve in
       one commit stage. A line is freed only when no copy or forward reads it.
     - ``unit_txq`` (merge, forward and pick in every cycle order), pipeline model of ``make model``,
       ``top_rand_all``
   * - 4
     - A CPU writes part of a line, gets B, then reads the line. The read waits for the write, the write queue
       is below its high watermark and reads are preferred, so nothing issues.
     - High
     - Write mode is also entered when no read is eligible or a read waits on a write, and left when no write
       is eligible.
     - ``top_partial_then_read``, ``unit_schbnk``
   * - 5
     - A due real-time read bans new WR and PRE or ACT to its bank, which are what its blocking write or its
       ECC fill needs.
     - High
     - The due read's blockers are exempt from the bans and inherit its priority. A late read passes it to
       the write it waits for before it asks for its check bytes, and a sub-word write passes it on to its RMW
       fill and that fill's ECC fill. A write counts as due only once it has its ECC line and its merge. The
       bound includes every step.
     - ``unit_schbnk`` for the write blocker. For the ECC fill and the RMW fill, the ``top_rt_ecc_*`` cases
       (chain lines in ``top_rt_ecc_d0_2rd_2r_ab_400`` and ``top_rt_ecc_mid_2r_ab_575``).
       ``top_rt_ecc_d0_2rd_2r_ab_400`` still misses the ECC-on bound and is listed as a known issue.
   * - 6
     - An evicted dirty ECC line's write-back waits below the high watermark. A real-time read misses on that
       line and its fill waits for the write-back, which nothing promotes.
     - High
     - An evicted line stays resident and hittable until its write-back's WR has issued. Inheritance follows
       ECC-wait and fill dependencies, including the RMW fill of a write that a late read waits for.
     - ``top_ecc_evict_rt``, and ``top_rt_ecc_subword`` and ``top_rt_ecc_subword_2r`` for a real-time read
       behind a sub-word write and its fills. Both meet the ECC-on bound with its sub-word write term.
   * - 7
     - An access accepted in the first cycle after reset is split under the reset-default configuration, then
       software sets the real map, and the access goes to the wrong place.
     - High
     - Before the controller runs, AR and AW wait unsplit in the port FIFOs and no write-buffer line is
       handed out.
     - ``top_reset_mid``
   * - 8
     - An RMW fill returns a double-bit error, the merged line becomes a full write, and a read forwarded from
       it returns the bad word with OKAY.
     - Medium
     - Write entries carry a poison bit per word. Forwarded poisoned words return SLVERR, and the data path
       writes a poisoned check byte.
     - ``top_ecc_rmw_dbe``, ``top_ecc_poison_forward``
   * - 9
     - With a PHY delay window of several cycles and reads four cycles apart, one dropped burst shifts every
       later burst onto the wrong tag with OKAY.
     - Medium
     - The PHY delay is fixed per operating point, every beat is expected on an exact cycle, and a missing or
       stray beat fails every outstanding read and raises an error.
     - ``unit_phy``, ``top_phy_drop``, ``top_phy_stray``
   * - 10
     - The idle page-hit read was counted at 10 request cycles and 5 return cycles, against 12.
     - High
     - Per-port decode before arbitration, a one-cycle arbiter, and the youngest-match selection overlapping
       pick stage one, for 7 plus 5 cycles.
     - ``top_lat_idle``
   * - 11
     - ECC on, best-effort writes pin the ECC lines that real-time reads need, so a real-time read cannot get
       a line and its deadline never starts.
     - High
     - At most 12 lines are taken (pinned by a read that is not real-time or by a write, dirty, or being
       written back), so four lines stay clean for real-time reads. A refused request starts the write-back
       of an idle dirty line. Writes pin only from their pick, and one read entry, one write entry and one
       buffer line are kept for a real-time read's fills and write-backs.
     - ``top_ecc_rt_reserve``, ``unit_ecc_cache`` (reserve pressure), the ``top_rt_ecc_*`` cases, and ``top_rt_ecc_dirty_fill`` for a
       real-time read that misses while every idle line is dirty
   * - 12
     - In 16-bank and BG organizations, per-bank refresh rotating over 16 single banks at REFIPB refreshes
       each bank only every second REFI.
     - High
     - A per-bank refresh covers the pair b and b+8, so one rotation of eight covers every bank within REFI.
     - ``unit_ref``, and the device model's per-pair interval check in ``top_util_rand``
   * - 13
     - With two ranks, a due real-time read on rank 1 waits while rank 0 finishes a 16-command group.
     - Medium
     - A due real-time read ends the other rank's group after the command in flight.
     - ``unit_schbnk``
   * - 14
     - ECC on, reads and writes pinning lines from insert cap accesses in flight at 14, far below the 25 that
       the bus needs.
     - Medium
     - Writes pin only from their pick. The utilization targets are stated with ECC off, and the ECC-on rerun
       reports its figures.
     - ``top_ecc_util_rand`` and ``top_ecc_util_seq`` (figures reported)
   * - 15
     - A read's RD issues, then a write to the same line updates the cached check bytes before the read's data
       returns, and the read decodes with the wrong check bytes.
     - High
     - A read's check bytes are taken at RD issue and travel with its tag.
     - ``top_ecc_rd_then_wr``, ``unit_ecc_cache`` (check bytes taken at RD issue)

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 38 8 26 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 16
     - All writes to one line. W1 is picked, W2 becomes a new entry, W1's pick is dropped, W3 merges into W2
       (locked by its copy), and W4 then merges into W1, the only unlocked entry. W1 issues W4's byte before
       W2 issues its own, so the DRAM keeps W2's byte although W4 was the last write.
     - High
     - A write merges only into the youngest unissued write to its line. If that entry is locked, picked or
       has a dependent read, the write becomes a new entry.
     - ``unit_txq``, message model of ``make model``
   * - 17
     - ECC on, port writes hold every write-buffer line and every queued write needs a clean ECC victim,
       whose write-back needs a buffer line. The same loop exists for reads and ECC fills.
     - High
     - One read entry, one write entry and one write-buffer line are kept for ECC fills and write-backs of
       any class, besides the real-time reserve. RMW and scrub accesses cannot use them.
     - ``top_ecc_write_sat``, ``top_ecc_rand``, ``top_ecc_reserve_rmw``, ``unit_qos`` (held requests parked
       for fills and write-backs). The rule is in the specification.
   * - 18
     - A write hits an ECC line while the line's write-back waits. The write stores a new check byte, then the
       older write-back issues with the old byte and frees the line, so the DRAM keeps the old check byte.
     - High
     - The write-back clears the dirty bits when it copies the bytes. When its WR issues, the line is freed
       only if it is unpinned and no byte became dirty again.
     - ``top_ecc_writeback_redirty``, ``unit_ecc_cache``, message model of ``make model``
   * - 19
     - Two due real-time reads to different rows of one bank each forbid the other's ACT, so both wait
       forever and every WR stops.
     - High
     - The row ban acts only on behalf of the oldest due real-time read of each bank, and the blockers of any
       due read are exempt.
     - ``unit_schbnk``
   * - 20
     - A fixed poison check byte gives a data-dependent syndrome, so about 28% of poisoned words decode as good
       or correctable.
     - High
     - A poisoned word's check byte is its computed check byte XOR a constant whose syndrome is uncorrectable.
     - ``unit_ecc`` (random poisoned words)
   * - 21
     - Ports alternate partial writes and full reads on one line, building a chain of dependencies that a
       real-time read of the line must wait behind, far beyond the bound.
     - High
     - A new write is held at insert while a read of its line waits for a write, so at most one write is ahead
       of the real-time read, and the bound counts it.
     - ``unit_txq`` (hold rule), and ``top_rt_mid_2r_ab_575`` and ``top_rt_d0_2rd_2r_ab_400``, whose
       saturating ports alternate partial writes and reads on lines that the real-time port also reads.
