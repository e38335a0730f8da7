Ardara-DDRC design review
=========================

The architecture was reviewed before design work began by reviewers who had no part in it and were given only
the requirements and the plan. They worked concrete cases through the plan and reported only faults they could
show. A second review of the plan followed with the same rules. Every fault of those two reviews was fixed in
the plan, and the specification states the resulting rule. A third review, under the same rules, covered later
changes to the architecture: the queue rules with ECC on, the waits for ECC cache lines and two races in the
row sub-controller. Each change was reviewed from its written proposal, and a later change to the refresh
column hold from its description. A fourth review, under the same rules, covered two later changes from
their written proposals: a hold register per port for a write held at the write insert, and the lookup
rules for a waiting write under the cap of eight writes, with the lookup state when ECC is switched off.
A fifth review, under the same rules, covered three later changes from their written proposals: turns
between reads and writes for aged entries, the refusal of configuration writes while accesses are queued,
and the hold of a port write behind an earlier held write of its line, with a hold of its own for scrub and
initialization writes. A sixth review, under the same rules, covered two rules that were added to the
specification from a written proposal without a change of RTL: the row pick while a due read bans other
entries of its bank, and the limit of the timing sets. A seventh review, under the same rules, covered two
changes to the due-read rules from a written proposal: a hold on column commands of entries that are not
due to a bank that holds a due miss, and a hold of a row just opened for a due entry against the PRE of
another entry. It was done by reading the RTL and working cases by hand, without a run. An eighth review,
under the same rules, covered aging at the insert arbiters from its written proposal, with the insert wait
and the refresh count that it adds to the aging bound and the one-cycle longer front end of the real-time
bound. It worked the cases on paper from the documents. A ninth review, under the same rules, covered two
changes from their written proposals: due entries that hold a row and bar other writes only once they can
issue, and a repeated initialization that runs on set 0 from the rise of ``phy_init_start``, with a guard
against the commands before it. It worked the cases from the documents and the RTL, without a run. A third
change, the pick order among row misses for sequential reads, had no written proposal when the review was
held and was not reviewed. An eleventh review, under the same rules, covered two scheduler rules from a
written proposal before their RTL was written, an owner lock on the row of an aged hit and a real-time ECC
write-back that counts as due only while no refresh holds its bank, and worked the cases by hand from the
documents and the RTL, without a run. Its rows were then brought up to date with the RTL as built and the
cases, phases and assertions added with it, and one row was added for a gap in the built RTL that a new
assertion found. A row of the third review onward whose fault is still open
says so. The last column names the regression case or unit bench phase, the formal job, the model of
``make model`` or the bound assertion that covers the row, or says that none does.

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
       ``top_rt_ecc_d0_2rd_2r_ab_400`` meets the ECC-on bound on seeds 1 to 4 since the one-write rule and
       the inheritance of the older reads (rows 22 to 24).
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

Third review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 38 8 26 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 22
     - ECC on. Internal reads hold four read entries, one of them an ECC fill that waits for its line's
       write-back, and port reads take the rest down to what the real-time reserve lacks. A real-time read
       is admitted, but its own ECC fill may not take a real-time entry, so it waits at insert for another
       line's write-back and fill, which no term of the bound counts.
     - High
     - 16 read entries are kept for ECC fills, one for each cache line, and fills never take the real-time
       reserve. Every grant leaves both shortfalls free, so an ECC fill, and a real-time read while fewer
       than four hold entries, is always admitted.
     - ``unit_qos`` (fill reserve and random phases), and the assertions ``a_ecc_fill_rsv``,
       ``a_ecc_rsv_kept`` and ``a_ecc_fill_max`` in every top-level case
   * - 23
     - ECC on. Two sub-word writes to one line arrive behind an older best-effort read of the line that is
       refused its ECC line. The second write is held in the write insert register until the first one's
       WR, so the writes of every port wait behind it. Reads stay eligible and the write queue cannot reach
       its watermark, so only aging drains the first write once its read has a line.
     - High
     - Open at the third review. The hold is kept, and the lookup rules of rows 27 and 29 bound the older
       write's wait. The hold register per port and the write-mode cause of the fourth review (rows 40 to
       43, 46 and 47) replace the stall of every port, so a held write now holds only the later writes of
       its own port.
     - ``unit_txq_stall`` (a write to another line enters while the write is held), and
       ``top_ecc_wr_stall``, which measures the writes of other ports beside a held write
   * - 24
     - A blocking write waits for every older read of its line, and those reads now inherit the real-time
       read's priority. The proposed term counted 62 reads at one column command each. With ECC off 63
       such reads fit, and the write follows the last of them only after RTW, so the term was up to 12
       cycles short.
     - Medium
     - The bound adds 1 + (K - 1) x max(B, CCDL) + RTW. With ECC on the fill reserve leaves room for
       K = 47 such reads (197, 195 and 192 cycles at 575, 400 and 200 MHz). With ECC off K = 63 (261, 259
       and 256 cycles), and a same-line chain of up to 31 further writes adds 1 + max(B, CCDMW) for each
       (527 cycles).
     - ``top_rt_ecc_chain`` (the longest chain is one write). With ECC off, ``top_rt_chain``, whose bound
       adds both ECC-off terms
   * - 25
     - A frequency switch drains the queues while a write is held at insert behind the last queued write to
       its line. When that write's WR issues, both queues are empty for a cycle, the drain can pass, and
       the held write enters during the switch.
     - Medium
     - The write queue does not report itself empty while a write is held for its line, and a held write
       enters in the cycle in which the older write's WR issues.
     - ``unit_txq`` (held write and empty flag). No top-level frequency switch case
   * - 26
     - A best-effort read that inherits a real-time read's priority is granted one of the four clean lines
       while 12 lines are taken. The specification counted a pin by a best-effort read as taken, so a cache
       checker sees a 13th taken line.
     - Medium
     - The pin of a read or RMW fill that inherits counts as a real-time pin, and its line is not taken.
       The section on real-time deadlines and the taken-line rule of the ECC cache section state it.
     - ``unit_txq`` (the older read of an inheriting write asks for its line as real-time). The ECC cache
       receives such a request as a real-time read, which ``unit_ecc_cache`` covers
   * - 27
     - 12 lines are taken and a line past 12 waits for its write-back. A real-time read that needs a new
       line is refused every 6 cycles, and general lookups that hit taken lines are granted in between.
       Each grant cleared the count of refusals, so the drain never started and the write-back waited below
       the write watermark without limit. Hits of RMW fills cleared it in the same way during a general
       wait.
     - High
     - Only a write-back's WR clears the count, and a refused real-time lookup sets it to its maximum, so
       the drain starts about 6 cycles after the refusal.
     - ``unit_ecc_cache`` (the model's count checked in every cycle, drain request phase)
   * - 28
     - Eight general sub-word writes hold their lines early while their merges wait, and a late real-time
       read waits for a ninth sub-word write. The cap of eight writes with a grant held the inheriting
       write's lookup, and its RMW fill is asked only after that grant, so the read waited for another
       write's merge and WR.
     - High
     - Writes that inherit a late read's priority are exempt from the cap, and so are their early lookups.
     - The assertion ``a_write_cap``, ``top_rt_ecc_subword``, ``top_rt_ecc_subword_2r`` and the other
       ``top_rt_ecc_*`` cases
   * - 29
     - A best-effort read is refused and becomes the waiting lookup. No other general lookup was asked until
       it had a line, so every queued read whose check bytes were cached also waited for a whole
       write-back.
     - Medium
     - Lookups that were never refused are asked between the retries of the waiting lookup. After its
       fourth refusal the other general lookups are held until it is granted, because a stream of hits
       could otherwise keep every taken line pinned.
     - ``unit_ecc_cache``, and ``top_ecc_util_rand`` and ``top_ecc_util_seq``, whose utilization with
       ECC on did not fall
   * - 30
     - The write-back term counted one precharge-activate for each of the nine writes ahead of a write-back
       but none for its own. A write-back started while the other buffer's write-back is queued can also
       wait for a write entry until that one issues.
     - Medium
     - The write-back in the worst wait for a line takes 10 x PA (867, 635 and 376 cycles at 575, 400
       and 200 MHz with all-bank refresh), and that wait counts two write-backs. The real-time addition for
       a line past 12 counts the same ten (849, 617 and 358 cycles).
     - The worst-wait checks of ``top_ecc_rand``, ``top_ecc_rand_words`` and ``top_cnt_rand_ecc``, and the
       bound of ``top_rt_ecc_inherit_lines``, compute the corrected terms
   * - 31
     - While a lookup waits, a real-time read falls late behind a write, and the write takes a line past
       12. After the read, the count returns to 12 and the waiting lookup is still refused, once more for
       each such read.
     - Medium
     - The worst wait for a line is stated only for a wait in which no real-time read is late or due.
     - ``top_ecc_rand`` and ``top_ecc_rand_words`` run every port best-effort, and ``top_cnt_rand_ecc``
       every port low-latency, so no real-time read is late during their waits
   * - 32
     - A sub-word write is granted its line before its merge and then waits for an older read of its line
       that has no line yet, which the waiting lookup can hold back. The liveness argument assumed that no
       pinned entry waits for an entry without a line.
     - Low
     - Liveness is argued from the cap instead. At most eight such writes pin lines, so at least four
       taken lines are released by reads and write-backs.
     - No directed case. ``top_ecc_lookup_cap`` sends sub-word writes behind reads of their own lines
       while reads of many ECC lines keep lines taken, and requires every response, but it does not show
       that a write held its line while its read had none
   * - 33
     - The proposed steps of the sub-word term added up to 224 cycles at 575 MHz against a stated total
       of 227, and the inheritance step left out one cycle.
     - Low
     - The inheritance step is 8 cycles and the merge step 7, so the totals stay 225, 179 and 129 cycles
       (219, 173 and 123 with one rank).
     - ``top_rt_ecc_subword`` and ``top_rt_ecc_subword_2r`` compute the bound with these totals
   * - 34
     - Under a drain the scheduler stays in write mode. A late real-time read waits for its ECC fill, which
       is the due entry, but the text said only that a due read ends write mode.
     - Low
     - Every due entry ends write mode, due ECC fills and RMW fills included, because the picker's due
       input carries them.
     - No test yet
   * - 35
     - A line is dirtied again while its write-back is queued, and a refusal starts a second write-back of
       it, so a real-time read's fill would wait for two write-backs.
     - Medium
     - None needed. A line whose write-back is outstanding is not idle, so no second write-back of it
       starts before the first one's WR. The specification now says so.
     - ``unit_ecc_cache`` (second write-back check and a phase that dirties lines during their
       write-backs)
   * - 36
     - An ACT is chosen in the cycle before a rank's refresh count reaches the postponement limit. The
       proposed interface rule forbade an ACT from the first cycle at the limit, but the withdrawal uses
       the registered urgent flag, which rises at least one cycle later, so the ACT issues and a checker
       at the slot interface fails.
     - Medium
     - The rule is stated in the design document against the registered refresh request and urgent
       flags, and the interface keeps its existing refresh rule.
     - ``unit_schbnk`` (ACT race with all-bank and per-bank refresh, and a same-cycle check in every test)
   * - 37
     - ECC on. A due ECC fill hits an open row, and in the cycle in which it falls due a PRE of its bank is
       chosen for an aged read of another row. The proposed rule named only port reads falling due.
     - Low
     - The withdrawal and the text cover every due entry of the bank summaries, that is due ECC and RMW
       fills and inheriting writes as well.
     - ``unit_schbnk`` (a due fill against a chosen PRE). No ECC-on top-level case
   * - 38
     - A real-time read loses its own ACT, chosen in the cycle in which it fell due, to the withdrawal. The
       lost cycle was charged to the pick pipeline term, and the time to serve a bank that was given
       another row left out FAW.
     - Low
     - The cycle is charged to the precharge-activate term, whose write recovery is not paid in that
       case, and RAS + RPPB + FAW + RCD (59, 41 and 21 cycles) stays below that term.
     - No test yet
   * - 39
     - Per-bank refresh at 400 MHz. A due real-time read waits for a blocking write, which waits for 63
       older reads of its line that are due and hit the open row, while the refresh of that bank pair
       reaches its limit. Each due hit is let through the refresh's column hold while the bank's
       precharge timer runs, and each RD extends that timer, so the REFPB comes about 263 cycles after
       the refresh became urgent, past the next interval end (REFIPB 195), and the owed count exceeds L.
     - High
     - The exemption ends RC after the row's ACT, on a timer that column commands do not reload, so the
       refresh waits at most RC + B + RTP and the pick pipeline after the ACT, then RPPB.
     - ``unit_schbnk`` (a run of due hits against an urgent per-bank refresh)

Fourth review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 38 8 26 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 40
     - Four ports stream best-effort writes. Port 1 reads line L, port 3 then writes W1 to L, which waits
       for that read, and W2 to L, which is held in port 3's hold register. The proposal took both write
       watermarks to 0 while any write was held, so write mode lasted as long as any write was available.
       The read never issued, so W1 never issued and the drain never ended, and every read that was not
       due waited for the write traffic to pause. ECC on or off, and the same for a held scrub write.
     - High
     - The drain is raised only while a write that a held write waits for is ready to issue, with no older
       read of its line left, its ECC line held and no lock. That write is picked as aged. Its older reads
       get read mode and the aging bound.
     - ``unit_qos`` (drain against the ready flags of the awaited writes, random phases). No top-level
       case streams writes against such a read yet.
   * - 41
     - W1's WR issues in the cycle in which W2 of its line is found held, because W1's read-blocking mark
       clears only a cycle later. The youngest unissued write then names no entry. In the next cycle W2 is
       refused for another cause, for example a read of the line at the read insert, and moves to its hold
       register to wait for the WR of entry 0, which may never come. The port's writes stop.
     - High
     - The queue reports whether the awaited entry is valid. A write moved with no valid entry, or whose
       awaited WR issues in the move cycle, is retried at once. A spurious retry only repeats the insert
       check.
     - ``unit_qos`` (retry flag against the model, with random validity and WR timing), and
       ``unit_txq_stall`` for the entry that the queue names
   * - 42
     - A best-effort port holds W2 for line L while a low-latency port writes L now and then. After each WR
       that W2 waits for, the other port's write reaches the insert first, by class or by timing, and W2 is
       held again. The held port's writes, to every line, wait as long as the other port writes L.
     - Medium
     - Held writes are retried oldest first and ahead of every new port write, so a later held write never
       passes an earlier one. A port write whose line has an earlier held write that may be offered is
       itself held behind it, and a hold returns only once no earlier hold of its line waits, so no later
       port write enters ahead of a held write on its line.
     - ``top_ecc_hold_overtake``, ``unit_qos_hold``
   * - 43
     - A held port write is parked by an ECC write-back in the cycle in which its hold is registered. Had
       the registered flag outlived the swap, the load term would have let a port grant overwrite the
       write-back in the next cycle whenever it was refused for a cycle, and the write-back, whose dirty
       bits were already cleared, would be lost.
     - Medium
     - The held flag is set only for a port write that the insert register keeps, never in the cycle after
       a move or an internal grant, and a parked request still returns before any new grant.
     - ``unit_qos`` (held flag and load against the model, internal writes in the random phases), and
       ``a_hold_move`` and ``a_hold_return`` of the ``ard_qos`` checker
   * - 44
     - ECC on. Write X is the waiting lookup and is locked by a forward copy. Meanwhile reads of eight
       other lines are refused and marked, and eight sub-word writes younger than them are granted their
       lines early and fill the cap of eight writes. When the copy ends the cap keeps X from being asked,
       so its wait never ends, and the eight writes wait for the marked reads, which the wait holds back.
       The queues never drain. The liveness argument of row 32 holds for a waiting read only.
     - High
     - While a write waits, other general writes are asked only while it has a lookup in flight, so after
       its answer at most seven general writes hold lines and it always has room. Marks of writes hold back
       the lookups that were never refused only while the cap has room.
     - ``unit_txq_lookwait``, also run within ``unit_txq``. The same stall without a waiting lookup (a
       marked write kept out by a full cap) has no directed case.
   * - 45
     - A quiesce or a frequency switch drains the queues with RUNNING at 0, so a CFG write may change
       ECC_EN while accesses are queued. A request in flight at the change left its entry busy and the
       cap count raised, and stale marks could hold every general lookup once ECC was on again. Cleared in
       mid-RMW, the fill returns unmerged and the sub-word write stays locked, so the drain never ends and
       acknowledged data is never written. Set under queued accesses allocated with ECC off, reads decode
       with the check bytes of an earlier use of their entry, and writes store theirs into that line.
     - High
     - A write to CFG or ECC_BASE gets PSLVERR and changes nothing unless the controller is stopped.
       After the first initialization only a write that clears ECC_EN may change a value, and only once
       the data path and the ECC cache have been idle for 8 cycles with no dirty line. While ECC_EN is 0
       no entry asks for a line, and the marks and the waiting lookup are cleared.
     - ``top_ecc_en_drain_on``, ``top_ecc_en_drain_off``, ``unit_csr``, ``unit_txq``
   * - 46
     - ECC on, in read mode, with eight general writes granted and ready below the high watermark, so the
       cap has no room. A port writes a sub-word word of a line and then reads the line. The write is
       never asked for its line, so it is not available, and the read that waits for it does not enter
       write mode. With no refused lookup there is no drain, and while other ports keep reading the
       eight writes wait for the watermark, so the read waits without limit. A write held at insert
       behind such a write waits the same way, with its port's writes. The argument for row 44 had taken
       each granted write to issue within S, the aging bound of a read, but aging does not enter write
       mode.
     - High
     - An aged ready write that hits its open row enters write mode once read mode has lasted 64 cycles
       (row 47). The writes that hold the cap age from their allocation, so they issue and free room
       without waiting for a read.
     - ``top_ecc_cap_subword`` (the sub-word write and its read behind eight waiting writes, both held
       to S + F, with the full cap shown by ``c_lookup_cap_subword``), ``unit_schbnk`` (aged writes below
       the high watermark)
   * - 47
     - With the hold per port, writes of other ports are no longer throttled by a held write. In
       ``top_ecc_wr_stall``, seed 1 in the simulator, three ports keep the write queue above its low
       watermark, so write mode never ends, and reads of four other ports waited up to 35,676 cycles
       against the 2,745 that the aging bound gives at 575 MHz. The held port waited 41,465 cycles,
       because the RMW fill of the write it waits for is one of those reads. Aging does not end write
       mode.
     - High
     - An aged ready read that hits its open row ends write mode once write mode has lasted 64 cycles, and
       an aged write enters it in the same way. While an aged entry of the present direction waits, the
       watermarks and the drains keep the direction for 64 cycles. The rules are off while an entry is due
       or a write inherits, so the real-time bound keeps its terms. The aging bound of the interface
       specification counts one turn per older entry.
     - ``top_age_wr_load``, ``top_age_wr_load_ecc`` (every read against the aging bound under write
       streams), ``top_ecc_wr_stall``, ``unit_schbnk`` (aged reads and writes, both at once)

Fifth review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 38 8 26 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 48
     - BL16, four 256 B read bursts of one port wait in the return buffer when a quiesce starts. The queues
       drain, and a CFG write sets BL32. The return path reads BL32 live, so it waits for beat 2 of a 32 B
       line that was never written, and the port's R channel stops with the burst half sent.
     - High
     - CFG fields other than ECC_EN, and ECC_BASE, cannot change after the first initialization, and no
       port is admitted before it, so the return path never sees BL32 change.
     - ``unit_csr`` (every set-up field refused after INIT_START)
   * - 49
     - A burst that was partly split when the quiesce started stays split for the whole quiesce, because
       splitting needs the controller running. A guard that waited for the split refused every retry of a
       changing CFG write, so the documented retry loop never ended.
     - Medium
     - The port terms were dropped from the guard. Clearing ECC_EN is the only change allowed after
       initialization, and it raises the data limit, so the rest of a cut burst stays legal.
     - ``unit_csr`` (clearing ECC_EN in a quiesce accepted)
   * - 50
     - TWO_RANKS is set in a quiesce after an initialization of rank 0 alone. The map then sends accesses to
       rank 1, whose mode registers were never written. A change of REF_PER_BANK in a quiesce carries the
       owed refresh count into the other mode with no stated outcome.
     - Medium
     - The fields that the DRAM depends on, ECC_BASE and setting ECC_EN are refused after INIT_START, so
       they change only through a reset and a new bring-up.
     - ``unit_csr``
   * - 51
     - ECC on, a write leaves its check byte dirty in the cache. Clearing ECC_EN empties the cache and loses
       it, and after ECC_EN is set again a read of the word is "corrected" to data that was never written,
       with OKAY.
     - Medium
     - Clearing ECC_EN is refused while any line is dirty or a write-back is pending.
     - ``top_ecc_en_drain_off`` (flushes, then retries on PSLVERR). ``unit_csr`` cannot drive the dirty
       flag, which comes from the ECC cache.
   * - 52
     - A hold whose earlier hold of the same line was held again, and so cannot be offered, still stopped
       the new writes of every port.
     - Low
     - Only holds that may be offered stop new port writes.
     - ``unit_qos`` (random rounds on one to six lines against the unit model)
   * - 53
     - The proposal did not say when a hold's age and line bits clear. A bit that outlived the write it
       named could make two ports wait on each other.
     - Low
     - A new hold clears its own bit in the other holds' fields, and a write held again keeps its age. The
       rule is stated in the design document.
     - Assertion ``a_hold_age_order`` (no two valid holds name each other as older), in ``unit_qos_hold``
       and at the top level
   * - 54
     - STATUS.INIT_BUSY could fall while the last initialization write waited in the internal hold, so a
       port write of its line could enter first.
     - Low
     - INIT_BUSY stays 1 while an initialization write is held.
     - ``top_ecc_init`` only. No directed case.
   * - 55
     - 200 MHz, one rank, ECC off. 32 best-effort reads to different rows of bank 0 under three write
       streams that keep the write queue above its low watermark. Each aged read ends write mode, but the
       next read needs a row cycle, so read mode is left at once, and each read then waits for a whole write
       turn of 64 cycles. The last read issues at least 2,519 cycles after its insert, against a proposed
       bound of 2,205.
     - High
     - A turn entered because the other direction had nothing to issue gets no 64-cycle minimum. The aging
       bound counts one turn per older entry, S = AGE + 64 x E + B0, with E as in the interface
       specification.
     - ``unit_schbnk`` (32 chained reads of one bank at 200 MHz against that bound)
   * - 56
     - A real-time port with deadline 0 keeps one read queued, so some read is always late. With the aged
       rules off while any read is late, the eight writes that fill the cap of row 46 never get write mode.
     - High
     - The aged rules are off only while an entry is due, a write inherits a late read's priority, or a late
       read meets a write drain.
     - No directed case. ``unit_schbnk`` (aged phases with real-time reads mixed in) and the ``top_rt_*``
       cases
   * - 57
     - The pick key's age field saturates at 255 cycles, and a new read takes the lowest free entry. With AGE
       at its reset value of 256 every aged entry ties, the lower entry wins, and an aged read in a high
       entry can be passed without limit by newer reads in lower entries.
     - High
     - The age field of an aged entry holds 128 plus its wait past AGE in steps of 128 cycles, from a
       14-bit count that saturates at 16,383 cycles, above the aging bound with the reset values for one
       rank and for two, so aged entries stay in age order to within 128 cycles.
     - ``unit_qos`` (an aged entry in entry 63 against newer aged entries at AGE 256, past 4,095 cycles)
   * - 58
     - Two ranks. The aging bound left out the rank-group term, which an aged read of the other rank waits
       for.
     - Low
     - The per-entry term E adds the rank group, one burst and the rank-to-rank gap with two ranks.
     - No two-rank case of aged reads
   * - 59
     - Two aged reads of one bank at 200 MHz, each a miss to the other's row, closed each other's row in
       turn, and none of 32 chained reads issued in 20,000 cycles. Found by the designer's own test.
     - High
     - An aged miss does not close a row that holds an aged ready hit.
     - ``unit_schbnk`` (chained reads of one bank)

Sixth review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 38 8 26 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 60
     - The proposed rule promised a PRE or ACT within 4 cycles to every entry of another bank whose command
       was legal. A miss to a bank whose open row holds a ready hit is never given a PRE by the open-row
       rule, and a read whose check bytes are not valid is not ready, so neither gets its command.
     - Medium
     - The rule covers only an entry that the row pick may choose, by the bank timers and the open-row rule.
     - ``unit_schbnk`` (phase ban_others)
   * - 61
     - "No other row command pending" was not defined. With two ranks, an urgent refresh PREA of the other
       rank in the same cycle as a column command defers the ACT, and an aged entry that becomes eligible a
       cycle later then wins the pick, so the ACT comes 6 cycles after the entry appears.
     - Medium
     - The rule states that entries held back by the ban are left out of both pick stages, and gives the
       4 cycles only when the entry is the only one its rank may choose and its rank has no refresh and no
       power-state request.
     - ``unit_schbnk`` (phase ban_others)
   * - 62
     - One rank, PD_IDLE or SR_IDLE of 16. A read is queued in the cycle a PDE or SRE is chosen, or while it
       waits to become legal. The entry still issued, because the power request follows the queue a cycle
       late and no withdrawal covered it, so the read paid a second XP (21 cycles past RDLAT against 17) or
       SR before the SRX could be issued.
     - Medium
     - The row sub-controller withdraws a PDE or SRE candidate in every cycle in which its rank has an
       access queued. A read queued in the cycle after a PDE or SRE has issued still pays the XP or SR that
       must pass before the exit, and the wake-up table of the interface specification now counts it.
       ``top_pwr_entry_race`` holds reads whose AR handshake falls at or after the entry to that bound
       (17 cycles past RDLAT against 22 for power-down, 190 against 198 for self-refresh).
     - ``top_pwr_entry_race``, assertion ``a_pwr_entry_idle``
   * - 63
     - WDLAT 17, BL32, WR 1003, RPPB 100. Every sum that the proposed limit named stayed within 1,024
       cycles, but WDLAT + B + WR + RPPB did not, and a read with auto-precharge after the write reached the
       saturating arm of the bank's precharge count.
     - Low
     - The limit names WDLAT + B + WR + RPPB beside RAS + RPPB and B + RTP + RPPB.
     - ``unit_schbnk`` (phase ap_limit)
   * - 64
     - The specification also states the behaviour past the limit ("a larger distance is timed as 1,024
       cycles"), so the saturating arm is not unreachable, and a proof over legal timing sets only cannot
       show a fault in it equivalent.
     - Low
     - The arm is tested with two timing sets past the limit. The next ACT must come no earlier than the
       first command of each distance plus the smaller of the distance and 1,024 cycles.
     - ``unit_schbnk`` (phase ap_limit)
   * - 65
     - Found by the deadline proof, not by the review. Idle-timer page policy with a timer of 0 and a short
       timing set (RAS of 1). The idle close chose a PRE to a bank in the cycle of a due read's own ACT,
       before the hit summary showed the read, and no withdrawal covered an idle close. The PRE issued,
       the read's RD was dropped, and the same ACT and PRE followed every 6 cycles, so the read never
       issued.
     - High
     - The idle close leaves out a bank activated in the last two cycles, as the entries' PRE already did.
       The timing sets of the regression (RAS of 9 cycles or more) cannot reach the loop.
     - Job ``rt_bmc`` of ``fv_sch.sby`` in ``make formal``

Seventh review
--------------

.. list-table::
   :header-rows: 1
   :widths: 4 38 8 26 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 66
     - One rank, ECC off, 575 MHz. Bank 0 is held open at row R0 by hits while 60 best-effort reads of line
       L (row R1) and then a write W to L wait. Real-time reads D1 of L and D2 of row R2 of bank 0 fall due
       in one cycle, D1 first. D1's row opens, and the due-hit ban keeps bank 0 on R1 through the 60 reads
       (4 cycles each), RTW, W's WR and its recovery. D2 then needs RPPB, RCD and its read, at least D + 351
       cycles against its bound of D + 320. The term for a further real-time read ahead (RAS + RPPB) leaves
       out that read's own blocking write, older reads and write chain, and the FAW wait of the second ACT.
       The proposed rule that a due entry keeps its fresh row makes this the case for every two due reads of
       one bank.
     - High
     - Each further outstanding real-time read ahead adds one precharge-activate term and its own additions
       to the bound. Done in the design document's table of further terms and in the testbench's bound.
       B0, the bound of one read at deadline 0, has no further read and is unchanged.
     - ``top_rt_two_due_write_chain`` (361 cycles against 1,154; it failed the old bound of 320) and
       ``top_rt_two_due_chain`` (24 reads of L, the most the ports can queue, 217 cycles). ``fv_sch`` job
       ``rt_deep`` cannot reach it with 4-entry queues, and its harness still adds RAS + RPPB.
   * - 67
     - Short timing set (RAS 2, RPPB 1, RCD 1), no real-time port. Reads H and M of two rows of closed bank 0,
       in different groups. In the cycle H's ACT is in the slot, stage one still sees the bank closed and
       picks M's ACT. Stage two sees the bank open, skips H as stale and registers M as a PRE, which never
       passed the fresh-bank check or the open-row rule. The PRE issues two cycles after the ACT, before H's
       RD, and the same steps repeat with the roles swapped, so neither read issues. With M due this is the
       path of the deadline proof's second counterexample. The proposed rule covered only ACTs of due
       entries.
     - Medium
     - Stage two drops a winner whose bank opened after stage one picked it as an ACT. The fresh-bank check
       and the due-hit ban then cover every later pick, and no window per bank is needed. Done: row stage two
       keeps each bank's open flag of the cycle before and drops an ACT winner whose bank has opened since.
     - Assertion ``a_pre_after_act`` of the ``fv_sch`` harness (no PRE for an entry in the two cycles after
       an ACT to its bank), checked by ``rt_bmc``, which catches the deliberate test bug M137. Job
       ``rt_deep`` still fails by another path (see the README's known issues)
   * - 68
     - Two ranks, read mode in rank 0. Rank 0 holds a due miss in bank 0 and ready hits only in bank 0, which
       the proposed column hold keeps back. They still count as available, so the rank group neither counts
       nor switches, and rank 1's ready hits wait until the due read's PRE, up to about 43 cycles at 575 MHz.
       No bound is broken.
     - Low
     - Entries held back by the column hold, or by the refresh column hold, do not count as available for
       the rank and direction decisions. Done for the column hold of a due miss. Entries held by the
       refresh column hold still count, because the interface specification requires an aged write to turn
       the direction after 64 cycles even while it is held.
     - Phase due_hold_rank of ``unit_schbnk``, which catches the deliberate test bug M138

Eighth review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 38 8 26 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 69
     - ECC on. Ports 0 to 3 real-time, each with four 256 B bursts outstanding, so the real-time reads hold
       more than the reserve, and port 5 keeps a sub-word write waiting. Real-time reads need more free
       entries than the fill reserve lacks, every other port read one more. Entries free one at a time and
       a real-time port takes each, so ports 5 and 7 are never offered and aging at the insert cannot help
       them. With ECC off the same holds with the fixed threshold of four free entries.
     - High
     - Once real-time port reads hold the reserve, a real-time read is admitted as any other port read, ECC
       on and off. With ECC off the other reads need more free entries than the real-time reserve lacks.
       Done in ``ard_qos``.
     - ``top_insert_age_rt_subword`` (passes before and after the change with its stimulus, so it does
       not show the fault), phase ``rt_reserve_off`` of ``unit_qos`` (the ECC-off threshold), which fails on the old RTL
   * - 70
     - Two real-time ports and aged ports 6 and 7, both real-time ARs at the arbiter in one cycle. Takes go
       aged to 6, class to 1, aged to 7, class to 0, so port 0 loses three takes, not one. Without aging it
       already loses one take to port 1, one more than the front-end term of 3 allows.
     - High
     - The front-end term is 2 + 2k for k ports programmed real-time (4 for one port). Every total of the
       real-time bound is recomputed, and the testbench counts k from the programmed classes.
     - ``top_insert_age_rt2`` (two aligned real-time ports, bound with k = 2), the real-time phases of
       ``unit_qos`` with k = 1 to 3, and ``ard_qos_arb_sva``
   * - 71
     - Two ranks at the reset values: Q is 19,685 cycles, past the wait-count saturation of 16,383. The
       proposal also dropped the conditions AGE >= 127 and the added cycles with the aging rules off.
     - Medium
     - The conditions are kept, and the specification states the bounds only where Q and Q_w are at most
       16,383 cycles, which two ranks at the reset values miss. The wider count was not built. Open, and
       listed in the README's known issues.
     - The testbench's aging bound checks both conditions before it checks a wait
   * - 72
     - ECC on: queued reads may wait W_q for their check bytes, so the insert wait is not AGE + Q. Held
       sub-word writes keep up to eight RMW fills, and RMW fills and scrub reads take freed entries without
       a read take.
     - Medium
     - The insert wait with ECC on is AGE + W_q + 16 and W_BE = W_LL = AGE + 2 x W_q + 16. The specification
       states that this takes RMW fills and scrub reads to use at most 20 of the entries freed within
       W_q, which the design does not bound. Open, and listed in the README's known issues.
     - ``top_insert_age_rt_subword``, ``top_ecc_rand`` and ``top_cnt_rand_ecc`` against W_BE and W_LL
   * - 73
     - ECC on: a port write held behind an unissued non-merging write of its line gets its B only after its
       return is inserted. The proposal's write bound left out the hold and gave no count of freed write
       entries.
     - Medium
     - The specification adds the wait of the awaited write and the return, each within Q_w, and the design
       document counts 32 - 2 - 9 = 21 freed write entries, at least 16.
     - ``top_insert_age_held_wr``, which failed on the old RTL
   * - 74
     - REF.LIMIT 0: the owed count reaches 1, so a refresh count of 2L per rank misses one.
     - Low
     - R = N x (L + max(L, 1) + ceil(T / I)), with L = min(REF.LIMIT, 8).
     - The testbench's bound functions, which compute R from the programmed limit
   * - 75
     - An aged flag registered from the count is set one cycle late and stays set for a cycle after a class
       take, so a new request can win an aged turn after a wait of 0.
     - Low
     - The flag is registered from the count's next value and cleared with the take.
     - Phases ``insert_age_limits`` and ``insert_age_retake`` of ``unit_qos``, and ``ard_qos_arb_sva``

Ninth review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 38 8 26 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 76
     - ECC on, eight real-time ports. Ports 1 to 7 read four hot lines whose ECC lines are cached, at
       DEADLINE 2 to 4, so a due read that can issue is queued in every cycle. Port 0's late read is refused
       a line because 12 lines are taken and a line past 12 is dirty, and its write-back starts. The
       write-back writes another line, so it neither blocks a read nor inherits, and the write bar keeps it
       back as long as some due read can issue. The proposal lifts the bar only during a drain while no due
       entry can issue, so the read waits as long as the other ports keep reading. The bound's term for a
       line past 12 takes the write-back within one turnaround, a refresh and ten precharge-activates.
     - High
     - An ECC write-back of real-time class, which a real-time read's miss started, passes the write bar
       as a blocker does and counts as due for its row from the cycle it can issue. It also turns the
       column picker to writes as a write that a read depends on does, because due reads would otherwise
       keep the picker in read mode while the write-back holds its row against a due miss of its bank.
       Done in ``ard_sch``. Every due read adds RTW + 2 x max(B, CCDMW) + (WDLAT + B + WTRL) + 2 x PA for the two write-back
       buffers (191 cycles at 575 MHz), in the design document's table of additions, the testbench's
       bound and ``a_due_read_bound``.
     - Phase rt_wb of ``unit_schbnk``, and ``top_rt_wb_bar``, which fails on the scheduler before the change
       and also when the write-back passes the bar without turning the picker to writes.
   * - 77
     - ECC off. A due read waits for write W, which covers only part of its line. W can issue and holds its
       row as a due hit. Narrow reads of W's bytes are forwarded from W, and each forward locks W for its
       copy. In each locked cycle W could not issue, so under the proposal its hold drops, and a due miss to
       another row of the bank, due later than the read, closes W's row. The next forward and the next due
       miss repeat it without a bound. The read hold after a PHY fault drops every read's hold the same way.
     - Medium
     - A due entry counts from the first cycle in which it is due and ready until it issues or stops being
       due, so a copy lock or the read hold, which both end by themselves, keeps its row and its ban. The
       column picker counts such a write as available for the direction through a copy lock. Done in
       ``ard_sch`` and ``ard_sch_col``.
     - Phases due_hold_lock (a blocker locked three cycles in every six beside arriving due misses) and
       ban_others (a due read that loses its ready flag keeps its ban) of ``unit_schbnk``
   * - 78
     - ECC on, sub-word blocking write. The proposal lifted the write bar for every write during a drain
       while no due entry could issue. One read then meets such a wait at its fill's lookup, at the fill's
       ready flags, at the RMW fill's lookup, at the merge and before its own lookup after the merged WR,
       each costing the commands already chosen and a write-to-read turnaround (25 cycles at 575 MHz), with
       nothing to stop WRs, PREs and ACTs to the read's bank meanwhile. The proposal gave the term per wait
       without a count, and neither the bound table nor the testbench's bound held it.
     - Medium
     - The drain exception is dropped. The bar keeps its condition (a due read or an inheriting write,
       whether or not it can issue) and adds the real-time write-back of row 76, so no new term arises.
       Done in ``ard_sch``.
     - ``top_rt_hot_lines`` and its rows for seeds 18, 81, 277, 356 (Verilator) and 397, 571, 663
       (simulator), which stopped the controller before, and phase due_blocked_hold of ``unit_schbnk``
   * - 79
     - The design document's real-time bound still says that while a due read waits no PRE or ACT goes to
       its bank for an entry that is not due, and that a due read whose row is open keeps its bank until
       its RD. With the change both hold only once the read, or the entry it waits for, can issue. The
       interface specification's sentence that every due entry ends write mode at once needs the same
       limit.
     - Low
     - The rules are stated for a due entry that can issue, the text says once that a due entry that waits
       holds no row, and the term of row 76 is given. Done in the design document and the interface
       specification.
     - None needed beyond the text
   * - 80
     - The queue model of the ``fv_sch`` harness makes every write ready and builds no chain, so the
       deadline-progress proof never meets a due or inheriting entry that cannot issue, which is what the
       change is about. The bench phases due_ban and ban_others asserted the old rule.
     - Low
     - The bench phases now check the new rule. A harness write that waits for an older read of its line
       is open.
     - Phases due_ban, ban_others and due_blocked_hold of ``unit_schbnk``. ``fv_sch`` does not cover it
       yet.
   * - 81
     - One rank, per-bank refresh, REF.LIMIT 1, PD_IDLE not zero (no pull-in, so the owed count sits at 0),
       set 2 active (REFIPB 97). The drain ends in the cycle in which rank 0's interval ends. The next
       interval takes set 2's length, because set 0 reaches the active copy a few cycles later, and ends
       inside the guard of about 172 cycles, so the owed count reaches 2 before a refresh can issue.
     - Medium
     - ``ard_ref`` flags an interval that ends from the previous cycle to two cycles ahead
       (``ref_interval_near``), and the sequencer takes the slots only while it is clear. At most the
       interval in progress then ends in the guard. Done. An interval end that follows REF.EN set in the
       three cycles before the rise is not flagged, and the specification says so.
     - Ten rounds of ``unit_seq`` around the end of a 40- to 59-cycle interval at REF.LIMIT 0 and 1 (three
       reach an owed count of 2 without the flag), and the flag check at every interval end of
       ``unit_ref``. ``top_reinit_slow_set2_pb_l1`` and ``top_reinit_slow_set2_pb_l0`` place INIT_START from
       28 cycles before to 4 cycles after an interval end of set 2, and fail on the sequencer before the
       guard and the flag.
   * - 82
     - The proposal gave the slots back after the guard without saying where ``phy_init_done`` is awaited.
       With a PHY that answers after the guard, the table could start while ``phy_init_start`` is high.
     - Low
     - Drain, take the slots, raise ``phy_init_start`` with the set-0 load, settle, guard, give the slots
       back, wait for ``phy_init_done`` with the start held, then the refresh wait and the table. Done.
     - Assertions ``a_table_after_phy`` and ``a_init_fall`` of ``ard_seq_sva`` and the phases of
       ``unit_seq`` with a PHY that answers at once and one that answers after the guard
   * - 83
     - The guard G is taken from a two-stage registered maximum of the active copy. One more stage, or a
       load one cycle later, latches the previous set's G (115 at set 1 instead of 166), and sums of
       16-bit fields can wrap.
     - Low
     - G is latched in the cycle in which the second stage has seen set 0, and the sums are formed on 18
       bits and saturated to 16. Done.
     - Assertion ``a_init_guard`` of ``ard_seq_sva`` (it catches a settle of 3) and the guard check of
       ``unit_seq``
   * - 84
     - CTRL.INIT_START while running, with an AR granted in the same cycle. The drain is judged in the next
       cycle, while the queue still shows empty, so the read lands after the slots are taken and issues
       during the PHY handshake, ahead of the mode-register table. The frequency switch waits eight cycles
       for this, the initialization did not.
     - Low
     - The initialization's drain starts with the same eight-cycle settle. Done.
     - Phase of ``unit_seq`` with an insert that lands after INIT_START, and ``top_reinit_insert``, which
       writes INIT_START from 2 cycles before to 12 cycles after an AR and an AW handshake.
   * - 85
     - The interface specification said that the previous set stays active up to the first command of the
       table, at least max(RFCAB, XSR) of set 0 after every earlier command, and the design document that
       set 0 is loaded once ``bnk_quiet`` is set before the table.
     - Low
     - Set 0 applies from the rise of ``phy_init_start``, no command is issued within G of it, and the
       condition on I is that of set 0 (I > RPAB + 32 + the largest of G and every entry's gap). Done in the
       interface specification, the design document and the test plan.
     - None needed beyond the text
   * - 86
     - Frequency switch from set 2 to set 0: REFAB on set 2, PREA 58 cycles later (RFCAB 56), SRE, the
       acknowledge, and SRX 115 cycles after the REFAB. Measured with the set active at the later command,
       set 0's RFCAB of 162 is broken at the SRX, and the device model flagged ``top_freq_switch``,
       ``top_freq_multi`` and ``top_freq_multi_2r``, which had passed.
     - Medium
     - The RTL is unchanged. The interface specification states that the commands before a rank's SRE
       bind the commands after its SRX only through SR and XSR, because the switch's SRE waits for the old
       set's rules and the device refreshes itself, and the device model takes the same rule at SRE. A
       repeated initialization has no SRE, so there set 0's rules reach back across the rise. Done.
     - ``top_freq_switch``, ``top_freq_multi`` and ``top_freq_multi_2r`` with the device model that measures
       every rule with the set of the later command, and ``top_reinit_slow_set``,
       ``top_reinit_slow_set_pb``, ``top_reinit_slow_set2`` and ``top_reinit_slow_set2_pb``

Tenth review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 38 8 26 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 87
     - ``row_taken`` tied to 0 at the row sub-controller, or any fault of its decode. The offer checker
       formed its issue flag from ``row_taken`` itself, so its assertion that an issued command is not
       offered again never had an antecedent, and the four-stream phase still passed at 100.0%. Removing
       stage one's half of the lowest-class rule also passed every assertion.
     - Medium
     - The checker takes an ACT's issue from its bank opening and checks ``row_taken`` against it, checks
       both stages of the lowest-class rule over the next two offers, checks that stage two drops a due,
       aged or low-latency winner only for its own issued command, and covers a drop of the best winner in
       a cycle that still offers a command. Done in ``ard_sch_offer_sva``.
     - ``unit_schbnk``, which fails through ``a_taken_act`` with ``row_taken`` at 0, and mutant rows M148
       to M153
   * - 88
     - Short timing set with RPPB 1. A due miss's PRE issues in cycle X, and stage two would send its ACT
       for X + 2. The issued-entry rule drops it, so the ACT is offered in X + 3.
     - Low
     - None in the RTL. The design document states the delay and the RPPB of at least 3 that makes it free
       in every timing set of the test plan.
     - The scheduler proofs ``rt_bmc`` (depth 28) and ``rt_cover``, run on the change during the review
   * - 89
     - The figures of "Row pick" were those of the change before it was placed on the repaired scheduler,
       a read was said to need 4 row-command cycles, and an offered command was said to be usually
       issued, while a probe of rank 0's candidate in the window of ``top_util_seq_streams_k26``, made in
       the review, counted 6,198 refused offers of 15,653.
     - Medium
     - The text gives 2 row-command cycles per read, the refusals and the figures that ``make test``
       measures now. Done.
     - ``top_util_seq_streams_k26`` and ``top_util_seq_streams_k20`` in both simulators
   * - 90
     - Per-bank refresh and ECC on with the stream traffic. A per-bank copy of
       ``top_util_seq_streams_k26``, run in the review, gives 87.8% with the change against 77.8% before
       it, with no urgent refresh in the window and early refreshes only in cycles without an entry
       command. A refused ECC fill of a best-effort read loses two offers, and the reads
       behind it wait with it.
     - Low
     - None. ``top_ecc_util_seq`` gives 71.5% in both simulators with the change and 71.6% before it
       (seed 1).
     - ``top_ecc_util_seq`` on the scheduler before and after the change, seed 1
   * - 91
     - Two ranks. With a column command in the cycle and both ranks offering a row command, the bank unit
       issues one of them, and the other rank's lowest-class command loses its next two offers.
     - Low
     - None in the RTL. With the streams split across two ranks each rank has its own row slot, and the
       bench measures 97.0% with the rule and 96.9% without it (seed 1). No top-level two-rank stream case
       is run.
     - Phase util of ``unit_schbnk``, streams on two ranks, which also fails without the rule through its
       repeated offers (2,091 in 1,454 reads)
   * - 92
     - ``top_util_seq_streams_k26``, rank 0, probed in the review: 6,181 of the 6,198 refused entry offers
       are lowest-class ACTs,
       refused for RRD (4,312) or for the bank's own ACT, RPPB or RC timer (1,845). ``bnk_act_soon`` does
       not yet show the command offered in the cycle before, and each refusal keeps that entry out of two
       offers. The row slot still has 4,331 empty cycles, so the target is met.
     - Low
     - Open. The correction belongs to the bank unit's look-ahead, which this change leaves as it is.
     - The stream cases, which meet 85% with the refusals
   * - 93
     - ``row_taken`` is decoded in ``ard_sch`` from the bank unit's event registers and now reaches stage
       two, and the decode reads the rank of each slot as one bit.
     - Low
     - None in the RTL. The path starts at a register of the bank unit and adds a 4-bit compare before the
       valid bits of the final pick, and the decode uses the slot and rank layout that ``bank_touch``
       uses beside it. The timing of ``ard_sch`` at 575 MHz is left to synthesis.
     - ``make lint``, ``make elab`` and ``unit_schbnk``. Synthesis of ``ard_sch`` was not run.
   * - 94
     - A withdrawn lowest-class command counts as offered and loses its next two offers, which "Real-time
       read bound" did not say. The test plan placed ``c_freed_cycle_used`` in the cycle after an issue,
       where it is two cycles after.
     - Low
     - One sentence each in the design document and the test plan. Done.
     - None needed beyond the text
   * - 95
     - The four-stream phase of ``unit_schbnk`` passed at 85.7% on the scheduler without the change, so
       it neither showed the fault nor guarded the rule.
     - Medium
     - The phase also fails when more than 1 row offer per 100 reads repeats a PRE or ACT issued for its
       rank in the two cycles before. Done.
     - Phase util of ``unit_schbnk``, which fails on the scheduler without the change (1,714 repeats in
       1,286 reads, seed 1) and passes with it (1 repeat in 1,500 reads)
   * - 96
     - One rank, timer page. A due real-time read waits for write W0 of its line, and W0 waits for an
       older best-effort read R of that line, an aged miss. The due read bars every other write, so the
       write queue stays above its high watermark and the row picks prefer writes. Every aged barred write
       ranks above R, R is offered once in 4,000 cycles while barred writes open and close its bank, and
       ``a_due_read_bound`` fires.
     - High
     - No RTL change. In the design R inherits the deadline two cycles after the due read, through the
       queue's mark of the reads that W waits for, and then ranks above every barred write. The bench's
       queue model did not pass that mark and now does. Dropping the write preference of the row picks
       while a due read bars the writes was reviewed as a repair and not taken, because the case does not
       arise with the mark. Done.
     - ``unit_schbnk`` seeds 1, 2, 4, 7, 13 and 14, which fail on the bench without the mark, with and
       without the offer rule
   * - 97
     - The scheduler bench tied the write predecessor pointer to 0, so a chain of a due read, a write, an
       older read and an older write of one line never passed its priority to the older write. It also
       counted a write awaited by a due read as holding a cycle before the scheduler's registered wait can.
     - Low
     - The bench points each write at the older unissued write of its line, as the queue does, and counts
       an awaited write from the cycle in which it is ready after the wait began. Done.
     - ``unit_schbnk`` seed 2, which flagged an ACT in the one cycle in which such a write was ready, and
       seed 12, which stalled on the chain
   * - 98
     - One rank, seed 14 of ``unit_schbnk``, phase random. A due real-time read waits for write W0 of its
       line, W0 waits for an older best-effort read R, an aged miss of bank 4, and bank 4 is open for an
       aged write hit that the due read bars from the column picker. An aged miss may not close an aged
       hit, so R was never eligible in the bench and ``a_due_read_bound`` fired.
     - High
     - No RTL change. As in row 96, R is due in the design two cycles after the due read, and a due miss
       may close the row. The seed passes with the bench's mark.
     - ``unit_schbnk`` seed 14
   * - 99
     - Any entry that a due read waits for and that is not itself due. A miss that is not due may not close
       a row that holds an aged ready hit, and a write barred by a due read still counts as a ready hit of
       its bank, because the bar acts in the column picker only.
     - Medium
     - The design holds because every entry of a due read's wait chain is due once it can issue: the
       blocking write and its chain, the reads that the write waits for, the ECC and RMW fills and the
       real-time write-backs. Open: the invariant is not asserted in the bench.
     - ``unit_schbnk`` random phase at seeds 1 to 16 with the bench's mark (passes); no assertion of the
       invariant
   * - 100
     - An aged write miss with the write queue below its high watermark in read mode while aged reads keep
       arriving. The direction bit of the row pick key ranks above the age, so every aged read goes first.
     - Low
     - Open. The bound on writes behind older writes holds only while the row picks prefer writes, in
       write mode or at the high watermark, so the interface specification's oldest-first order among aged
       entries does not hold across directions in the row pick.
     - None
   * - 101
     - Two ranks, all-bank refresh, seed 13 of ``unit_schbnk``, phase refresh. A due read of rank 1 issues
       its RD, and in the cycle of its issue report the bench's queue model frees its entry and fills it
       with a best-effort read of rank 0, while an early REFAB of rank 0 is offered with no due read on
       rank 0. ``a_refresh_urgent_only`` paired the entry's registered wait with the new read's rank and
       fired.
     - Low
     - The checker counts an entry only while it is valid, due and not reported issued, as the
       scheduler's bank summaries do. The design was right. Done.
     - ``unit_schbnk`` seed 13, and on a copy with the early-refresh wait rule removed from the row
       picker the check still fires in the refresh and random phases

Eleventh review
---------------

.. list-table::
   :header-rows: 1
   :widths: 4 38 8 26 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 102
     - One rank, REF.EN 0. Seven ports keep read hits of one open row of a bank queued and an aged read of
       another row of that bank waits. The column picker issues a RD to the bank every 4 cycles, and each RD
       puts the bank's earliest PRE B + RTP after it (9, 7 and 6 cycles at the three sets), so the PRE never
       becomes legal. At 400 and 200 MHz the PRE look-ahead rises for a cycle between RDs and the PRE offered
       then is refused. With the owner lock alone the aged miss is allowed to close the row but never does,
       and it waits without a bound.
     - High
     - Required of the change. The column picker holds the hits of an open bank that holds an aged ready
       miss while no aged owner hit keeps its row (``bank_aged_miss_q``, registered beside
       ``bank_due_miss_q`` and masked with ``bank_aged_own_q``). Only due entries, writes that a due read
       waits for and the row's owner take column commands there, and held entries count neither for
       direction and rank nor for the aged turns. Done.
     - ``top_insert_age_bank_flood_noref`` at 575 MHz, phase aged_flood of ``unit_schbnk`` without refresh
       at the 575 and 200 MHz sets, and ``a_aged_miss_col_hold`` and ``a_aged_miss_pre_offered``. The
       400 MHz set is not run
   * - 103
     - The same case with all-bank refresh at REFI 3,146. Every refresh is urgent in the flood, and the first
       comes once the owed count reaches REF.LIMIT (8 x 3,146 = 25,168 cycles). A REFAB closes the bank and the
       aged read then wins the ACT, so the measured waits of 25,000 to 42,000 cycles are paced by refresh, and
       the owner lock alone would leave waits of up to about (L + 1) x REFI, above S.
     - Medium
     - Mended by the hold of row 102. The case prints the read's wait beside S and the number of refreshes,
       but not the aged read's PRE against the last urgent REFAB. Done.
     - ``top_insert_age_bank_flood`` and ``top_insert_age_bank_flood_refi4500``, each held to S. That the
       hold ends the wait without a refresh is shown by ``top_insert_age_bank_flood_noref``
   * - 104
     - The hold of row 102 without an exemption for owners. A low-latency write of the preferred direction
       opens the bank over the aged read through the direction bit, is not aged, so it does not protect its
       row, and the hold stops its own WR. After RAS the aged read closes the row, and the write wins the next
       ACT again. Neither issues until the write ages or the preference turns.
     - Medium
     - Required of the change. The row's owner (``ent_own_q``, passed to the column picker as
       ``sch_rq_own`` and ``sch_wq_own``) is exempt from the hold, as are due entries and writes that a due
       read waits for. An owner's column command comes RCD after its ACT, inside RAS, and the aged read's
       PRE follows it. Done.
     - None. No case is built to open a row for an owner that is not aged while an aged miss waits, and
       ``a_aged_miss_col_hold`` lets the owner through, so it does not test the exemption
   * - 105
     - An owner's row is closed under it by a refresh, a due miss or an aged miss while the owner is not aged
       or not ready. Its own bit stays set, and if another entry reopens the same row the owner keeps a row
       that was not opened for it.
     - Low
     - Required of the change. The own bit is kept only while the entry hits its row, or in the cycle
       after its ACT before the queue's hit flag follows, so it clears when a PRE, PREA, REFAB or REFPB
       closes the bank. Done.
     - None. ``ard_sch_aged_sva`` keeps its own owner, cleared when the bank closes, but does not compare
       it with the scheduler's bit, and no case is built to close an owner's row under it and reopen that
       row for another entry
   * - 106
     - Two aged reads of one bank at the 200 MHz set (RAS 9). The ACT issues in T, the own bit is set in T + 2
       with the queue's hit flag, and the owner summary is registered in T + 3, as the hit summary is now. The
       bank's recent ACT keeps stage one from a PRE in T + 1 and T + 2. Each row cycle serves its owner, with
       at most one turn and WTR before the owner's RD.
     - Low
     - None in the RTL. The own bit is set from the ACT's bank event and reaches ``bank_aged_own_q`` in
       T + 3, and ``bank_fresh`` keeps the bank's PRE out until then. Done.
     - ``unit_schbnk``, phase aged_chain (32 aged reads of one bank under a write stream at 200 MHz, each
       held to the aging bound), with ``a_aged_owner_kept`` bound in the bench
   * - 107
     - An aged write owns the bank of an aged read miss in read mode. The write counts for the aged turn and
       enters write mode within 65 cycles, then RTW, its WR and the write recovery come before the read's PRE,
       about 153 cycles at 575 MHz, within the two E of the write and the read. With a due entry the turns are
       off and a due miss may close the row.
     - Low
     - None in the RTL. The write is the row's owner, so the read miss's column hold lets its WR through,
       and as an entry that is not held it counts for the aged turn. Done.
     - None. The aged phases of ``unit_schbnk`` cover the turn, but no case queues an aged write that owns
       the bank of an aged read miss
   * - 108
     - An owner whose ready flag drops (forward copy lock or PHY-fault hold), and an owner freed and its slot
       refilled. An ACT is chosen only for a ready or live due entry, so no owner waits for a fill of its bank,
       and an owner that is not ready does not protect its row. Entries leave only at their issue report, which
       clears the bit in that cycle, so a refilled slot never inherits it.
     - Low
     - None in the RTL. The own bit is kept only while the entry is valid and not reported issued, and
       ``bank_aged_own`` counts only ready entries. Done.
     - None
   * - 109
     - ``top_util_rand``. The hold of row 102 adds a row cycle for every aged miss, and aged entries of both
       directions wait in most cycles of that case. In the proposal held aged hits still counted for the
       aged turns, which could give a turn in which they cannot issue, bounded by one turn.
     - Medium
     - Held entries do not count for the aged turns (``aged_rd_q`` and ``aged_wr_q`` take ``rq_live`` and
       ``wq_live``), and the turn checker counts the same entries. The design document gives no figures of
       the case before and after the change, and it now does (section "Read and write turns"): 70.4% in the
       simulator and 69.8% in Verilator, against 69.4% and 70.2% before. Done.
     - ``top_util_rand`` (seed 1, both simulators), against its target of 60%
   * - 110
     - Aging bound with the changes of rows 102 to 105. Every row cycle before the aged read's ACT serves an
       owner that the row pick put ahead of it, and a read owner was already queued when the read aged, so at
       most 63 reads are ahead, each within E. Two exceptions remain. The direction bit of the row pick ranks
       above age, and low-latency entries share the aged bit, so while the write queue stays at its high
       watermark every write miss of the bank wins the ACT over an aged read miss, which cannot turn the
       direction, and the wait has no bound (row 100 in the other direction). An aged write owner costs a turn
       and a write recovery, which E absorbs only through its turn term.
     - Medium
     - Open. The interface specification names the first exception at the end of section "Aging and
       outstanding reads", and S does not cover it. No rule lets an aged read miss turn the row pick's
       direction.
     - None
   * - 111
     - REF.LIMIT 0, one rank. A REFAB is due just as a real-time write-back becomes due. Every refresh is
       urgent at limit 0, so the refresh hold covers the write-back's bank from the request. The request
       registers fall two cycles after the REFAB issues and the refresh flag rises from its bank event, so no
       cycle is left between them.
     - Low
     - None in the RTL. The write-back is left out while the registered hold (``ref_hold_q``) is up, in
       the cycle of the REFAB's bank event, and from the next cycle while ``ref_busy_q`` is set, so no cycle
       is left between them. The registered hold lets the write-back count as due for one more cycle at the
       start of a hold. Done.
     - ``top_ecc_rt_wb_refresh`` and ``top_ecc_rt_wb_refresh_rfc237`` run REF.LIMIT 0 with all-bank refresh
       on two ranks, with ``a_rt_wb_bar_free``, which fails when a write-back raises the bar in a cycle
       after its bank was held or occupied. The one-rank case is not run, because the one-rank variant uses
       per-bank refresh
   * - 112
     - Two ranks, the write-back in rank 1 during rank 1's REFAB. Rank 0's writes issue during the refresh.
       Afterwards the write-back waits for at most the two column commands already chosen and a rank switch (6
       cycles) instead of the read-to-write turnaround (12) it paid before, and its ACT for a FAW wait inside
       its precharge-activate term. The write-back terms (191, 149 and 103 cycles) and the line past 12 terms
       (849, 617 and 358, per-bank 768, 561 and 330) were recomputed and count all of it.
     - Low
     - None in the RTL. The bound terms are unchanged, and section "Real-time read bound" of the design
       document states the rank switch. Done.
     - Phase rt_wb_ref of ``unit_schbnk``, in which 12 writes of rank 0 must issue within RFCAB of their insert
       during rank 1's refresh, and ``top_ecc_rt_wb_refresh`` and ``top_ecc_rt_wb_refresh_rfc237``, with the
       write-backs on rank 1 and the port traffic on rank 0. No case measures the write-back's own wait
       after the refresh against its terms
   * - 113
     - End of the refresh. Another entry's ACT to the write-back's bank, chosen on the same ACT look-ahead,
       reaches its issue cycle when the write-back's due miss is in the bank summary, and is withdrawn. The
       write-back's ACT issues one cycle later than before, inside the 31 cycles of write recovery that its
       precharge-activate term does not pay after a refresh.
     - Low
     - None in the RTL. The design document states the withdrawal and its cycle. Done.
     - None. Phase rt_wb_ref takes a write-back through an urgent refresh of its bank, but no other entry
       of that bank is queued, so the withdrawn ACT is not shown
   * - 114
     - Two ranks, ECC on, a due read in rank 0 and the write-back a hit in rank 1 when rank 1's refresh turns
       urgent. The proposed RTL takes the write-back out of the due entries only. It stays a blocker for the
       column picker, which ignores the refresh hold in its availability, so while the write queue is above
       its low watermark or a drain is raised the picker stays in write mode with only the held write-back
       eligible until the PREA, up to 31 cycles and the pick at 575 MHz, while the due read waits. The
       scheduler before the change did the same.
     - Medium
     - Required of the change. The same mask takes the write-back out of the blocker flags (``wq_prio``)
       that the column picker and the bank summaries see, so while a refresh holds or occupies its bank it
       is neither due nor a due read's blocker. Done.
     - None. ``top_ecc_rt_wb_refresh`` runs real-time reads on rank 0 and write-backs on rank 1, but it does
       not show a due read waiting while a held write-back keeps write mode, and no assertion checks the
       blocker flags
   * - 115
     - REF.LIMIT above 0. An early refresh issues in the cycle in which the write-back enters. Neither the
       early-refresh check nor the refresh hold sees it, and the refresh flag is set two cycles later, so the
       write-back counts as due for two cycles and can end write mode for nothing.
     - Low
     - The write-back is also left out in the cycle of the REFAB or REFPB bank event (``ref_start``), which
       leaves a pulse of one cycle. Done.
     - None. ``a_rt_wb_bar_free`` would flag a bar raised past that cycle, but no case is built to issue an
       early refresh in the cycle a write-back enters
   * - 116
     - In the proposal the refresh flag is cleared on the ACT look-ahead, which also waits for RRD, FAW and the
       power state. The write-back then stays out of the due class a few cycles longer than its bank is held,
       while no other entry can take the bank either. Per-bank refresh covers the bank pair as the refresh's
       own bank mask does, and the write-back's pair is refreshed once in its wait.
     - Low
     - ``ref_busy_q`` clears on the bank's own row timers (``bnk_rowtmr_soon``), which are not read in the
       cycle after the refresh's bank event. A REFPB sets it for its bank and, in the organizations that
       pair banks, for the pair bank. Done.
     - None. The checker behind ``a_rt_wb_bar_free`` clears its flag on the same timers, but a write-back
       left out too long raises no bar, so it would not fail. ``top_ecc_rt_wb_refresh_pb`` runs per-bank refresh with eight banks, which
       are not paired
   * - 117
     - A real-time lookup refused before its read is late. No late read meets the drain, so the aged turns stay
       on while the write-back is live, and an aged read can keep read mode for up to 64 cycles against it,
       which the write-back terms do not count.
     - Medium
     - The proposal's addition. ``sch_aged_off`` includes ``rt_wb_live_q``, so the aged turns are off while
       a real-time write-back counts as due, and those cycles are added to Q as the specification says.
       Done.
     - ``a_rt_wb_aged_off`` in every case with the aged row checker. With ``a_rt_wb_bar_free`` it failed
       in phase rt_wb_ref and in ``top_rt_wb_bar`` (seed 1) before the change. ``top_ecc_rt_wb_refresh`` and its variants run
       refused real-time lookups with ``a_aged_write_enters_write``, but the row's case, a lookup refused
       before its read is late while an aged read keeps read mode, is not shown
   * - 118
     - Both rules change specified behaviour, and the proposal gives no text for the interface specification or
       the design document.
     - Low
     - "Real-time deadlines" of the interface specification states when the write-back counts as due, and
       "Aging and outstanding reads" states the owner rule, the hold of row 102, the turn-off case of row 117
       and the exception of row 110. The design document's "Read and write turns" and "Real-time read
       bound" follow. Done.
     - None, the row is text only
   * - 119
     - An aged ready owner hit of a bank that also holds an aged miss issues its column command. In the
       cycle of its issue report the owner still counts in the bank's lock summary, so the registered hold
       of the aged miss drops for one cycle, and a hit of the bank that is neither due nor owner is picked
       in that cycle and takes a column command two cycles later. Found by ``a_aged_miss_col_hold`` in
       ``top_reinit_slow_set`` (seed 1, simulator) and ``top_rt_ecc_dirty_fill`` (seed 2, Verilator).
     - Low
     - The lock summary leaves out the entry whose column command is reported issued, as the due summaries
       do, so the hold has no gap. Done.
     - ``top_reinit_slow_set`` (seed 1) and ``top_rt_ecc_dirty_fill`` (seed 2, Verilator), with
       ``a_aged_miss_col_hold``, fail before the change and pass after it
