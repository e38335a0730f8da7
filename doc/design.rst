Ardara-DDRC design
==================

Ardara-DDRC splits the controller into a front end, which turns AXI bursts into DRAM-burst accesses and
orders them, and a back end, which chooses and times DRAM commands. The split follows the SDRAM controller
tutorial (section "Controller architecture", front end and back end). Column commands and row commands are
chosen separately, and each rank has its own row-command sub-controller, following the per-rank
sub-controllers of the DDR packet-buffer thesis (chapter 6, "The Controller"). All units run on ``clk`` and
connect only in ``ard_ddrc``.

.. code-block:: text

     AXI4 x8                                                        APB4   irq
       |                                                              |     ^
   +---v--------------+   accesses   +---------+  decoded   +---------v-----+
   | ard_axi          |------------->| ard_map |----------->| ard_csr       |
   | port FIFOs,      |              +---------+            | registers,    |
   | write buffer,    |                   |                 | timing sets,  |
   | return buffer,   |              +----v----+            | counters      |
   | per-ID order     |              | ard_qos |            +---------------+
   +--^-----------^---+              | insert  |
      |           |                  | arbiter |            +---------------+
      |           |                  +----+----+            | ard_seq       |
      |           |                       |                 | init, quiesce |
      |           |                  +----v-----+           +-------+-------+
      |  merge,   +------------------| ard_txq  |                   |
      |  forward                     | 64 RD    |   +---------+     |
      |                              | 32 WR    |   | ard_ref |     |
      |                              +----+-----+   +----+----+     |
      |                                   | entry state  |          |
      |                              +----v-----+        |          |
      |                              | ard_sch  |<-------+          |
      |                              | picker,  |                   |
      |                              | rank row |                   |
      |                              +----+-----+                   |
      |                              +----v-----+                   |
      |                              | ard_bnk  |                   |
      |                              | timers,  |                   |
      |                              | slots    |                   |
      |                              +----+-----+                   |
   +--+------------+                 +----v-----+                   |
   | ard_dp        |<--------------->| ard_phy  |<------------------+
   | fetch, route, |  read beats     | slots,   |
   | ECC codec     |  write beats    | read tags|
   +---------------+                 +----+-----+
                                          |
                                         PHY

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 12 60 28

   * - Unit
     - Job
     - Storage
   * - ard_axi
     - Eight AXI4 slave ports. Splits bursts into accesses, owns the write buffer and the return buffer,
       restores per-ID order, produces B and R.
     - Write buffer and return buffer, 128 lines of 64 B each, in four beat slices of 1R1W RAM
   * - ard_map
     - Decodes an access address into rank, bank, row and column under the programmed map. One decoder per
       port and direction, ahead of the insert arbiter.
     - None
   * - ard_qos
     - Traffic classes, token-bucket regulators, outstanding-read limits, the insert arbiter and the queue
       credits, and the per-entry age and deadline counters.
     - Regulator state, one age counter per queue entry
   * - ard_txq
     - The read and write queues with the same-line hazard CAM, merging, forwarding and the ordering rules.
       Exports registered entry state.
     - 64 read and 32 write entries in flops
   * - ard_sch
     - Two-stage column picker and one row-command sub-controller per rank.
     - Pick pipeline registers
   * - ard_bnk
     - Bank state, every timer of the active timing set, the final legality check and the two command slots.
     - Per-bank and per-rank timers
   * - ard_ref
     - Refresh credits per rank, postponement, pull-in and staggering.
     - Credit counters
   * - ard_phy
     - Slot registers toward the PHY, the write-data register, the read tag FIFO and read alignment.
     - Read tag FIFO
   * - ard_dp
     - Write-data fetch from the write buffer or an internal source, masks and check bytes, read decode and
       routing to the return buffer, the ECC cache, the scrubber or the RMW merge.
     - Write fetch schedule, scrub line buffer, merge FIFO
   * - ard_seq
     - Initialization from the mode-register table, and quiesce.
     - State only
   * - ard_csr
     - APB4 registers, the three timing sets and the active copy, interrupts and counters.
     - Registers

``ard_csr`` decides every APB response and takes the read data in the setup phase. A write's address,
data and strobes are also taken into registers in the setup phase, which APB holds stable into the access
phase, and the write runs at the end of the access phase from those registers and the registered PSLVERR.
The APB inputs, which arrive late in the cycle, therefore never reach the enables of the writable
registers. The refusal of a static write forms the change to CFG and to ECC_BASE side by side, and the
address chooses between the results.

Transaction queue
~~~~~~~~~~~~~~~~~

``ard_txq`` only wires its submodules together, so that each one can be synthesized and laid out alone.
The registers of the queue are spread over them without a new pipeline stage.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Module
     - Contents
   * - ard_txq_ins
     - Column-issue decode, the open-row lookup of both inserts, the take, forward, merge and hold decisions,
       the two free-entry pointers (``ard_txq_free``), the forward and merge copy slots and the registered
       insert results. It holds ``ard_txq_dep``.
   * - ard_txq_dep
     - Line compare of both inserts with every entry, and the same-line order state: the write each read
       waits for, the older write and the older reads each write waits for, and the youngest and
       read-blocking marks of the writes.
   * - ard_txq_rq
     - The 64 read entries with their fields, row-hit and ready flags. A new entry's dependency flags are
       picked here from the insert's compare.
   * - ard_txq_wq
     - The 32 write entries with their write-buffer line, byte mask and poisoned words, the RMW and copy
       locks, and the ready flags. It also flags the entries that hold a whole unpoisoned access and those
       that the inserted write covers, so the byte masks stay out of ``ard_txq_ins``.
   * - ard_txq_ecc
     - ECC line requests of the entries, described under "Queues with ECC on".
   * - ard_txq_hit
     - Row-hit update of one entry from the bank events, one instance for each entry and each insert.

AXI read port and bank unit
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each R channel (``ard_axi_rport``) and the bank unit (``ard_bnk``) are split into submodules with no new
pipeline stage, so their behaviour is the same cycle for cycle.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Module
     - Contents
   * - ard_axi_rport
     - The four-slot burst table with its age and same-ID matrices, the running burst and its fields, the
       line of the next beat, the bypass from return-buffer writes and the line release.
   * - ard_axi_rring
     - The 32-position line ring with its links, the free-position pick, the fill count and the full flag.
   * - ard_axi_rpick
     - The burst picks: the oldest allowed ready burst, the oldest allowed burst and the switch target,
       with the load fields of each.
   * - ard_axi_rret
     - The return-buffer read request, the read stage, the R output FIFO and the read-latency stamps.
   * - ard_bnk
     - Bank state, the timing-set loads, the legality check and the two slots, and the look-ahead export.
   * - ard_bnk_bank
     - The activate, precharge, column and masked-write timers of one bank.
   * - ard_bnk_rank
     - The column, activate-spacing, four-activate window, per-bank refresh, refresh and power timers of one
       rank, and its power-down and self-refresh state.

The next-burst pick forms the oldest ready burst and the oldest allowed burst, and the fields of each, side
by side, and hands both records to the port. The running burst's registers are loaded at its last beat and
in every cycle in which no burst runs, whether or not a burst may start, because an idle port reads none of
them. Their selects then depend only on the beat and the running flag, and whether any ready burst exists
chooses one of the two records just ahead of them, which keeps the ready check off the age compare and off
the wide field select. A burst with an error response is marked split and ready as it fills its slot, so
the picks read both flags from flops. The slots that are unfinished, and those of them that are not the
running one, are kept in registers from the next-state values of the slot table, so that the picks start
from flops. The write-buffer allocator forms each port's line count with and without a new line before
the round-robin grant and lets the grant pick one. A write port keeps the last-beat and new-access flags of its burst in
registers, updated with the address and the beat count, so that its write-buffer request does not wait on
the compares. Its B FIFO is a pointer FIFO, so BREADY from the port moves only the read pointer and the
count and never reaches the enables of the stored entries.

The other port FIFOs (``ard_axi_fifo``) keep their head in a register of its own and the other entries in
a ring behind it. A pop loads only the head, and a push writes its ring slot whether or not a pop comes, so
a late pop, such as the AR pop at the last access of a split or the AW pop at the last W beat, selects
only the head entry. A read port's split sets a flag one access ahead when its next access is the last, so
the compare of the access address with the burst's last access is not on the AR pop.

A bank's next activate after an auto-precharge may follow tRPpb after the precharge counter expires. The
bank keeps the precharge count plus tRPpb - 1 in a counter of its own, loaded from sums formed once for all
banks and stepped with the precharge counter, so that no add sits ahead of the activate timer's compares.
The counter matches the sum only while the timing set stays. The sequencer swaps the set in self-refresh,
when every precharge counter has expired, and a bound checker (``ard_bnk_bank_sva``) flags any other case.

Read path
---------

A read burst is accepted into its port's AR FIFO. The port splits it into accesses and reserves one
return-buffer line per access, in AR order, from a guaranteed quota of four lines per port and a shared
pool. The access address is decoded in the same cycle by the port's decoder in ``ard_map``, so the insert
arbiter sees decoded fields. The arbiter takes one read and one write per cycle and registers the winner.
``ard_txq`` inserts it, compares its line address with every queued entry and records its dependencies. The
picker chooses among the ready entries whose row is open, and ``ard_bnk`` checks the command against every
timer and places it in a slot. Read data comes back on its exact cycle, is matched to its tag by ``ard_phy``,
passes the decoder in ``ard_dp`` and is written into its return-buffer line.

Each port's R channel keeps its accepted bursts in a four-slot table and their return-buffer lines in a
32-position line table. An age matrix holds the AR order of the slots, so a slot is freed in the cycle after
its last beat is sent, whatever its age. A slot records where its first line is held, how many lines have been
split, whether the split is complete, and whether its first beat has been written, which it learns by
comparing every return-buffer write with its first line and beat. The return engine takes one burst at a
time. It loads the burst the interface specification's rule chooses as soon as the previous one ends, so an
idle port has its only burst loaded before the data arrives and the bypass from the return-buffer write to
the R register keeps the 5-cycle return path. A new line takes the lowest free position, and each position
links to the next line of its burst. A position is freed in the cycle after its line has been
returned, so a burst that stalls holds only its own positions. Only fully split bursts may overtake, so a burst on the R channel never needs a line or a ring position that an older
burst holds, and reservations stay in AR order, which keeps the per-port quota free of deadlock.

Insert arbiter
--------------

Each direction has one insert arbiter (``ard_qos_arb``, instances ``u_rd_arb`` and ``u_wr_arb``). Internal
requests and returning held writes are served ahead of it. Among the offered ports it gives class turns
and aged turns. A class turn goes to the highest class offered (real-time, then low-latency, then
best-effort), round robin within the class from a pointer per class.

The arbiter keeps a 12-bit saturating wait count for every port. The count runs in every cycle in which
the port presents a request while the controller runs, whether or not the port is offered (queue space,
regulator, MAX_RD or an internal request can keep it out), and it restarts at 0 when the port is taken.
For reads the request is ``axi_rd_valid``. For writes it is ``axi_wr_valid`` while the port has no write in
its hold register or on its way there. A port is aged from the cycle in which it has waited AGE cycles.
The aged flag is registered from the next value of the count and cleared by the take, so a port's next
request is never aged in the cycle after its take.

When an aged port is offered and the previous take was not an aged turn, the take is an aged turn. It
goes round robin among the offered aged ports, from a pointer of its own, and changes no class pointer.
Aged turns and class turns therefore alternate while an aged port is offered. An aged read turn is given
only while the shared part of the read queue has an entry (the threshold of the other port reads in the
table of section "Queues with ECC on", or with ECC off more free entries than the real-time reserve
lacks). A take that only the real-time reserve allows is then a class turn, and it cannot move an aged
port that is not offered back in the rotation.

For timing, the aged pick is made beside the class pick, on the offers masked with the registered aged
flags, and a 2:1 select chosen by the registered turn flag and the OR of the masked offers follows. The
wait compare uses the count before the increment, so the late grant only clears the flag.

Write path
----------

A write burst's W beats are accepted once its AW has been taken and a write-buffer line is held. The line
is written under the strobes. When the last beat of an access arrives, the access goes to the arbiter with
its line number and 64-bit byte mask. The queue merges it into the youngest unissued write to the same line
where the ordering rules allow, and otherwise inserts it as a new entry. B is sent when every access of the
burst is in the queue and visible to later reads. When a WR is placed in a slot, ``ard_dp`` reads the line's
beats from the write buffer, applies the masks and presents each beat WDLAT cycles after the command, then
frees the line.

Write hold
~~~~~~~~~~

A write that the same-line rules hold at insert leaves the write insert register, so that it holds back
only the later writes of its own port. ``ard_txq`` reports the hold (``txq_wr_ins_held``) with the
youngest unissued write of the line (``txq_wr_ins_wait_idx``, valid with ``txq_wr_ins_wait_valid``).
``ard_qos`` registers the report, and if the write is still not taken in the next cycle it moves into its
port's hold register while a new grant loads the insert register in the same cycle. The move uses only
the registered flag, so nothing is added behind ``txq_wr_ins_ready``. A scrub or initialization write
moves the same way into the internal hold register. ECC write-backs are never moved.

.. list-table:: Hold register of each port
   :header-rows: 1
   :widths: 25 75

   * - Field
     - Meaning
   * - Valid
     - The port's oldest write waits here. The port is not offered new writes, and neither is it in the
       cycle in which its write moves.
   * - Request
     - The fields of the insert register (133 bits)
   * - Awaited entry
     - Write entry whose WR ends the hold
   * - Retry
     - Set by a WR of the awaited entry, in the move cycle too, or at the move when no entry was named
   * - Age
     - One bit per other hold register and one for the internal hold, set for the holds that were valid
       when a new write was moved in. It is kept when a returned write is held again.
   * - Line
     - One bit per other hold register and one for the internal hold, set at every move for the holds
       whose write has the same line

At the move of a new write into hold register j, bit j of the age field of every other hold register is
cleared, so the new write is younger than each. A returned write that is held again keeps its age field
and its bit in the others, so holds of one line keep the order of their first hold, and no two valid holds
name each other as older. The insert register carries one more bit, set for a write that returns from a
hold, which also travels through the park register.

``ard_qos`` compares the line of the insert register with the line of every valid hold register and of
the internal hold. A port write whose line is that of an older hold is reported to the queue on
``qos_wr_ins_line_held``. The queue treats it as held, so the write is not taken, does not merge and takes
no RMW fill, and it moves like any held write. Every hold is older than a new write, and a returned write
is younger than the holds named in its age field. The compare reads registers only and runs beside the
queue's compare of 32 entries, so it adds one gate to ``txq_wr_ins_ready``.

A hold register is ready when its retry flag is set and no older valid hold has its line. Ready holds are
offered to the write arbiter ahead of every new port write, oldest first, and a hold that is not ready
holds back no new write. Its token, its write entry and, for a sub-word write, the read entry of its RMW
fill were taken at its first grant, so the retry grant takes none of them again, does not pop the port and
does not need ``seq_running``. The request then goes through the whole insert check once more. A returned
request that is refused for another cause stays in the insert register until it is taken, like any other.
An urgent ECC fill or write-back still parks a request that is refused but not moving, and a parked
request returns before any grant.

The internal hold has the fields of a port hold except age and line. It returns ahead of the port holds
and of new scrub and initialization writes, and behind ECC write-backs. No new scrub or initialization
write is granted while it is valid or while an internal write moves into it, and its return does not
answer ``ard_ecc`` again (``qos_iwr_ready`` stays low). Its write holds no port write except those of its
line. A held scrub write-back is stale by the time it returns, because the write that held it was inserted
after its scrub read, so it is written with every byte masked. While an initialization write waits in the
insert register, the park register or the internal hold, ``qos_init_held`` keeps ``ECC_CTRL.INIT_BUSY`` at
1 and port accesses are not admitted.

While a hold register or the internal hold waits for an entry that ``txq_wq_ready`` shows ready,
``qos_wr_drain`` is raised and ORed with ``ecc_wb_drain`` at the scheduler, and ``qos_wq_aged`` marks that
entry. A write that still waits for an older read of its line raises neither, so the drain never keeps
write mode against the read that the awaited write needs.

Write-buffer write port
~~~~~~~~~~~~~~~~~~~~~~~

Each of the four beat slices of the write buffer has one write port, which three writers share: the
read-modify-write merge from ``ard_dp``, merge copies, and the W beats of the eight ports. The merge of a
read-modify-write fill enters ``ard_axi`` on the inputs below. It has no ready, because fill data comes from
the DRAM on fixed cycles and cannot wait.

.. list-table:: Read-modify-write merge into the write buffer
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``dp_wb_wr_valid``
     - 1
     - One beat is offered in this cycle
   * - ``dp_wb_wr_line``
     - ``ARD_WBL_W``
     - Write-buffer line of the entry being filled
   * - ``dp_wb_wr_beat``
     - ``ARD_BEAT_W``
     - Beat of the line (0 to 3 with 64 B bursts, 0 or 1 with 32 B bursts)
   * - ``dp_wb_wr_data``
     - ``ARD_DATA_W``
     - Fill data of the beat
   * - ``dp_wb_wr_strb``
     - ``ARD_STRB_W``
     - Bytes to write, the inverse of the entry's mask for the beat

A beat offered in cycle T is registered and written into its slice at the end of cycle T + 1, so a read
of the line through ``dp_wb_rd_en`` sees it from cycle T + 2 on. The sender must never offer the same beat
in two consecutive cycles, which holds for the beats of DRAM bursts, and a bound checker asserts it.

The slice's write port goes, in this order, to the registered fill beat, to a merge copy's write and to one
W beat chosen round-robin over the ports. A merge copy reads its source beat one cycle before it writes, so
it does not read a beat in the cycle in which a fill beat for the same slice arrives, nor in the cycle after
a W beat was refused that slice. Because fill beats never hit one slice in two consecutive cycles and the
merge copy yields to a refused W beat, a W beat is refused a slice at most three cycles in a row. A merge
copy waits while a fill beat, the DRAM write stream's read or a refused W beat holds its slice. A W beat is
refused its slice only for a fill beat while the copy waits, and fill beats and the write stream's reads
follow read and write bursts on the data bus, which carries one direction at a time, so they leave the slice
free within a few cycles.

Latency budget
--------------

The idle page-hit read is budgeted at 7 cycles from the AR handshake to the RD in a PHY slot and 5 cycles
from read data at the PHY boundary to RVALID, against the target of 12 cycles beyond RDLAT.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
     - Unit
   * - 1
     - Split into an access and decode its address (per-port decoder)
     - ard_axi, ard_map
   * - 2
     - Insert arbiter registers the winner
     - ard_qos
   * - 3
     - Insert with the CAM compare and the row-hit flag
     - ard_txq
   * - 4
     - Pick stage one (winner of each group of eight)
     - ard_sch
   * - 5
     - Pick stage two (winner among groups)
     - ard_sch
   * - 6
     - Legality check and slot fill
     - ard_bnk
   * - 7
     - Slot register onto ``phy_cmd_*``
     - ard_phy
   * - +1
     - Read beat registered with its tag
     - ard_phy
   * - +2
     - Decode or bypass
     - ard_dp
   * - +3 to +5
     - Return-buffer write with a bypass to the R register, RVALID
     - ard_axi

ECC cache
---------

``ard_ecc`` holds the 16-line check-byte cache (``ard_ecc_cache``), the check-byte FIFO of the read path
(``ard_ecc_chkq``), the scrubber and the arbiter of its internal requests. Check bytes, their valid and
dirty bits, tags and pin counts are kept in flops, because every port of the cache (fill beats, write
check bytes, the RD capture and the write-back copy) touches a different part of a line in the same cycle.
Each line's check bytes with their valid and dirty bits sit in its own ``ard_ecc_cache_line``, one
instance per line.
The line and offset of every queue entry, with the FIFO of issued writes that wait for their check bytes,
are kept in ``ard_ecc_cache_ent``, the two lookup stages in ``ard_ecc_cache_look``, and the two write-back
buffers in ``ard_ecc_cache_wbb``.

A queue entry asks for its line on one request port, one request per cycle. Stage one compares the tag with
all 16 tags and chooses a victim from registered state: an idle invalid line, else an idle clean line, else an
idle dirty line, each searched from a pointer that moves past every victim taken. Stage two corrects the hit
for the line allocated in the previous cycle, with a compare of the two requests' tags made in stage one,
checks that the victim is still idle, applies the limit of 12
taken lines, and updates the line. The answer is registered, so it reaches ``ard_txq`` two cycles after the
request. The cache keeps no state for a refused request, which ``ard_txq_ecc`` asks again. A read is not
asked for while it waits for an older write, and a write only once it is otherwise eligible or, for a
sub-word write, once its RMW fill waits for no older write.

A line is taken while a best-effort, low-latency or internal read or a write pins it (a read or RMW fill
that inherits a real-time read's priority pins it as a real-time read), while it holds a dirty check byte, or while its write-back is outstanding. The count of taken lines is registered from the line
state, so stage two sees it one cycle late and adds the line that the previous cycle's operation took. Only a
stage-two grant can take a line that was not taken, because check bytes become dirty only under the pin of
their write, whose last check byte unpins the line in the same cycle as it sets the dirty bit, and a
write-back starts only on a dirty line. A general request that finds 12 lines taken is refused. If stage one found an idle dirty line and a
write-back buffer is free, the write-back of that line starts in the same slot, so the refused request frees a
line for its retry once the WR issues. When no write-back starts, every taken line is pinned or already being
written back, or both write-back buffers wait for their WR. Pinned lines are released by their own RD or check
bytes and written-back lines by their WR. A line with an outstanding write-back is not idle, so it is never
written back twice at once.

The write-back leaves through the write queue as a low-latency write, or as a real-time write when a
real-time lookup started it. A write queue below its high watermark
would otherwise keep it waiting while reads go (design review row 4), so the cache counts refused lookups
from one write-back WR to the next and, once the count reaches ECC_CTRL.DRAIN_AFTER while a write-back is
outstanding, raises ``ecc_wb_drain``. ``ard_sch`` then hands its column picker write watermarks of 0, which
enters write mode as soon as a write can issue and keeps it while one can. A refused real-time lookup sets the
count to its maximum, because the bound allows it one write-back and no more. The scheduler treats a
real-time write-back that can issue like a due read's blocker (section "Real-time read bound"), so due
reads of other ports do not keep it behind their write bar. The response, the count and
the request are each registered, so the drain adds no logic in front of the stage-two grant.

A write that holds a late real-time read's priority (``wq_inherit`` in ``ard_txq_ecc``) is looked up with
the real-time flag, and stage two does not apply the limit to it. It is granted a hit or an idle invalid or
clean victim, and it pins the line as a write, so the line counts as taken. Such a write can hold a line
past the 12th only because its late read waits for it. That read is not looked up until the write's WR, and
then it hits the write's line, so it would have used one of the four untaken lines and now uses none. Each
line past 12 therefore stands for one real-time read that needs no untaken line, and the untaken lines,
still clean and pinned only by real-time reads, are left to the other real-time reads. The RMW fill of the
write pins the same line as a real-time read, so it adds no line either.

The exception lasts longer than the wait. Once the write's check bytes are stored the line is dirty and
stays taken after the late read completes. Stage two therefore starts the write-back of an idle dirty line
in a slot with no request while the registered count is above 12 and no write-back was outstanding in the
last two cycles, and only every other cycle. The count and the outstanding flags lag the copy by a cycle,
and the spacing keeps a second write-back from starting before they show the first. The count returns to
12 one write-back after the late read has read. A real-time read that misses in that time with no idle
untaken line waits for that write-back, which section "Real-time read bound" counts.

.. list-table:: Cache events
   :header-rows: 1
   :widths: 30 70

   * - Event
     - Effect
   * - Read hit
     - Pin. Ready if its check bytes are valid, else one fill is requested for the line.
   * - Read or write miss, idle invalid or clean victim
     - Allocate (all valid and dirty bits cleared), pin. A read requests the fill.
   * - Miss, only a dirty victim
     - Copy the line and its dirty bits into a free write-back buffer, clear the dirty bits, queue the
       masked write. The request is refused and asked again.
   * - General request that would take a 13th line
     - Refuse it. Start the write-back of an idle dirty line, as for a dirty victim, if one is found.
   * - Slot with no request, more than 12 lines taken, no write-back outstanding
     - Start the write-back of an idle dirty line, as for a dirty victim, if one is found.
   * - Write with a late read's priority, 12 or more lines taken
     - Grant a hit or an idle invalid or clean victim as for a real-time read, pin as a write.
   * - RD issue (``bnk_col_issue``)
     - Read the access's 8 check bytes into the check-byte FIFO, unpin.
   * - Write data encoded (``dp_wchk``)
     - Store the check bytes of the written words, valid and dirty. The last beat unpins.
   * - Fill beat (``dp_fill``)
     - Store the bytes still invalid. After the last beat every byte is valid, or, if a beat came with a
       PHY fault, the fill is requested again.
   * - Write-back WR issue
     - Free the line if it is unpinned and clean after this cycle's updates.
   * - Flush (CTRL.ECC_FLUSH)
     - One line per lookup slot: start the write-back of a dirty idle line or drop a clean idle one. The
       flush uses every free slot and, while requests keep coming, every other slot, whose request is
       refused.

The worst wait of a read for its line, given in the interface specification (section "Waiting for a
line"), follows from the rules above step by step.

- T_wb, a write-back from its start to its WR. The copy, the buffer request, the internal request register,
  the insert arbiter and the insert take 5 cycles. The waiting lookup is retried every 6 cycles (pick,
  request, two stages, answer, busy clear), so the drain is asked for after at most 6 x N cycles, and the
  scheduler enters write mode 2 cycles later after one RTW. With ECC on a write is ready only with its
  line, so at most eight granted writes and the other write-back stand ahead of it (low-latency or
  aged writes may still be older), and with its own that makes ten precharge-activates, plus one refresh,
  the column commands already chosen and the pick and slot. Aged reads break the drain into turns
  (section "Read and write turns"), so each of the ten writes is charged max(PA, 64) + AT - 64 + 4, its
  precharge-activate or one read turn, with the commands chosen, the turnarounds and the pick.
- H, the waiting lookup until it is granted. After 4 retries no other general lookup is asked, so no new
  general pin is made. The lines held by writes may wait for reads that the waiting lookup holds back, but
  at most eight of the 12 taken lines are such, and the others are released by their own entries, each of
  which finishes its fill (F) and its scheduling (Q). A line left dirty needs one write-back, which may
  wait for the other buffer's (2 x T_wb). A waiting write is never kept out by the cap, because at most
  seven other writes hold it when the waiting write is answered, so the same term holds for it.
- 128 x H. Marked lookups become the waiting lookup in rotation order, so at most 63 other read entries and
  one write between two of them are served ahead of a read.
- The read's own fill (F) and scheduling (Q) follow, and it reaches the insert within AGE + W_q + 16
  (section "Wait at the insert").

The figures are loose, because every lookup ahead is taken to wait its own worst case one after another.
Serving marked lookups by age would not shorten the worst case, because the number of entries ahead stays
bounded by the queue size. Stopping all other general lookups during the whole wait would allow a batch
argument (all 12 taken lines turn over within one H), but it holds back every best-effort hit for a
write-back, so other lookups stay allowed for the first 4 retries. The measured waits are far below the
bound. The table gives the largest AR-to-first-beat latency of any read (all eight ports are best-effort in
these cases, so no low-latency figure is measured), printed by ``make test`` in the simulator, before and
after the drain, the rotation and the waiting lookup were built.

.. list-table:: Read latency with ECC on, AR to first beat (cycles, ``make test``, simulator)
   :header-rows: 1
   :widths: 40 20 20 20

   * - Case
     - Seed
     - Before
     - After
   * - ``top_ecc_rand``
     - 1
     - 52,991
     - 4,910
   * - ``top_ecc_rand``
     - 2
     - 35,139
     - 5,003
   * - ``top_ecc_rand_words``
     - 1
     - 23,540
     - 7,938

Letting lookups that were never refused go on during the first retries keeps the ECC-on utilization
figures: ``top_ecc_util_rand`` reports 45.8% before and 46.4% after, and ``top_ecc_util_seq`` 44.1% both
times (``make test``, simulator, seed 1). Both figures were taken before the change to the row hold of
section "Sequential reads with ECC on", which raises the sequential figure.

A read's RD issues at least WDLAT + B + WTR cycles after the WR of any older write to its words, and the
write's check bytes reach the cache within WDLAT + B cycles of that WR, so the capture at RD issue always sees
them. The bound checker confirms it on every RD.

The check-byte FIFO has the depth of the PHY's read tag FIFO (32). An entry can be read three cycles after the RD
leaves ``ard_bnk``, which is no later than the first beat that ``ard_phy`` can deliver even when it flushes
its tags after a fault. ``ard_dp`` pops it with beat 0 of every burst. With ECC off nothing is pushed or requested, the cache is held empty, and the read and
write paths keep their ECC-off timing, so the idle latency stays at 12 cycles.

ECC in the data path
--------------------

With ECC off ``ard_dp`` forces every write to the port source and leaves every ECC output idle, so its
write and read timing is the same as without the codec.

On the write side each issued WR carries its data source and per-word poison into the fetch schedule. The
beat is read from the write buffer, the ECC write-back buffer in ``ard_ecc`` or the scrub line buffer, all
with one cycle of latency, or taken as zero for an init write. In the same cycle as the mask, the encoder
forms the two check bytes of the beat and they leave on ``dp_wchk`` beside the data beat. Except for ECC
write-backs, which are raw bytes, a word with any byte written is written whole. Its uncovered bytes are
sent as zero, and a word that is marked poisoned gets its check byte XORed with the poison pattern. A word
that is only partly covered is treated the same way, although read-modify-write leaves none with ECC on. A scrub write-back that starts its fetch while ``scrub_wb_stale`` is set goes out with
every byte masked.

The code is an odd-weight SECDED code. The 64 data columns are the 56 bytes with three bits set, in
lexicographic order of their bit positions, followed by the eight rotations of 0x1F, so every check bit covers
26 data bits. The poison pattern 0x7F has seven bits set, which no column has. A poisoned word alone has
an odd syndrome that matches no column, and with one flipped bit its syndrome is even, so the decoder
never corrects it into good data. ``rtl/ecc/gen_ecc_defs.py`` writes both into ``ard_ecc_defs.vh`` and
refuses a pattern that one flip can turn into a column.

On the read side the check bytes are taken from the head of the check-byte FIFO with beat 0 of each burst
and held for the later beats. Both words of a beat are decoded in the existing decode stage (+2 in the
return path above), so ECC on adds no cycle to the return path. The decoder is an XOR tree over each word,
a syndrome compare and a bit flip, which fits the stage with room to spare. ``make synth`` has not timed
it yet. Port beats go to the
return buffer with SLVERR where a word is uncorrectable, fill beats go undecoded to ``ard_ecc``, scrub beats
fill the scrub line buffer and report their corrected and uncorrectable words at the last beat, and RMW
fill beats enter an 8-beat merge FIFO that writes the parent's buffer line under its inverted mask. Every
corrected or uncorrectable word of a port, scrub or RMW read is sent to the error log one cycle later.
The merge FIFO holds two bursts, so the write buffer's merge port must not hold it off for longer than
that. The bound checker fails on an overflow.

Queues with ECC on
------------------

Internal requests from ``ard_ecc`` pass the internal decode port of ``ard_map``, which turns a data line into
the ECC access that holds its check bytes (7/8 of the capacity plus A/8, aligned to one access) when the
request asks for it, and decodes the result like a port address. ``ard_qos`` grants an internal request
ahead of every port and loads it through the port 0 slot of its insert register. The entry is marked
internal there, so it never becomes due on port 0's deadline.

ECC fills and write-backs never wait behind a request that may itself wait for them. ``ard_ecc`` holds
them in registers of their own and offers a scrub access only while none is held. In ``ard_qos`` a fill or
write-back that finds the insert register held by ``ard_txq`` (for example a port write held by the
same-line rule behind a write that needs an ECC line) moves the held request to a park register and takes
its place. The parked request returns to the insert register before any new port grant. In ``ard_txq`` a
fill waiting at the read insert goes ahead of a sub-word write's RMW fill.

With ECC on, ``ard_qos`` keeps two counts next to the free-entry count: the read entries held by ECC
fills and those held by real-time port reads. A count goes up at the grant and down when ``ard_txq``
reports the release. The kind of every entry is noted at its allocation (an ECC fill is the one read that
is loaded by an urgent grant), so a release found at a column issue (registered to line up with the release
count) is charged to the right count, and a release that the issue does not explain is the end of the one
forward in flight. From the counts, two shortfalls are worked out. The free count is compared with
each reserve for every grant outcome and every number of entries taken, and the results are registered
as flags, so the arbiter reads registers only:

- F, what the fill reserve of 16 still lacks, and never less than 0. The cache has at most one fill
  queued for each of its 16 lines, because a line asks for a new fill only after the last beat of the
  previous one.
- R, what the real-time reserve of 4 still lacks, and never less than 0.

The requesters then leave the entries below, compared with the free count as the arbiter sees it.

.. list-table:: Queue reserves with ECC on
   :header-rows: 1
   :widths: 50 25 25

   * - Requester
     - Read entries left
     - Write entries left
   * - ECC fill
     - 0 (R once F is 0)
     -
   * - ECC write-back
     -
     - 0
   * - Scrub or init write
     -
     - 1
   * - Real-time port read, while real-time reads hold fewer than four entries
     - F
     -
   * - Real-time port read, once real-time reads hold four entries
     - as the other port reads
     -
   * - Scrub read, other port reads
     - F + R
     -
   * - Other port reads, while a sub-word write waited at a port in the previous cycle
     - F + R + 1
     -
   * - Sub-word port write (its RMW fill)
     - F + R + 1
     - 2
   * - Other port writes
     -
     - 2

An RMW fill can be granted in the same cycle as a read, so it leaves one entry more. Port reads leave
that entry too while a sub-word write waits, otherwise a steady stream of reads would take every entry
that frees and starve the write. A scrub read waits at the same limit as the port reads, and while it is
short of entries it lets real-time reads pass it, so it never holds them at their ports.

Every grant leaves at least F + R entries free. An ECC fill lowers the free count and F together, a
real-time read below four held lowers it with R, and every other read leaves F + R or more. Real-time
reads past their reserve wait with the other reads, because otherwise a stream of them takes every entry
that frees and no other port is offered, aged or not. With ECC off there is no fill reserve, a real-time
read needs one free entry while real-time reads hold fewer than four, and every other read leaves R. Releases
raise the free count at least as much as the shortfalls. An ECC fill therefore always finds an entry, and
so does a real-time port read while fewer than four hold entries, since R is then at least 1. Because no
fill is refused an entry, reads that wait for their check bytes cannot fill the queue against the fill they
need. Best-effort and low-latency reads can hold 44 entries with ECC on, well above
the 25 that keep the data bus busy. The checker of ``ard_qos`` asserts the F + R floor from the first
empty queue after ECC is turned on, and that ECC fills never hold more than 16 entries.

Every read entry carries its tag kind and every write entry its data source. ECC-line entries (ECC fills
and write-backs) share bits 32:5 with data lines, so the kind takes part in the line compare. Only port
reads forward, only port writes merge or serve as forward sources, and only port writes pulse the
visibility output that lets ``ard_axi`` send B.

``ard_txq_ecc`` asks ``ard_ecc`` for the line of one entry per cycle. A pick stage chooses, from
registered state, reads and writes in turn, and a second stage sends the entry's line address, so nothing
is added to the insert path. A read is asked for once it has no RAW dependency, a write once it is
otherwise eligible. The answer arrives two cycles later. A read becomes ready when the answer says its
check bytes are valid or, later, when ``ecc_line_full`` rises for its pinned line. A write becomes ready
when its line is granted. At most eight writes hold a grant or have a request in flight at once, so reads
still find lines while the write queue is full. Writes that inherit a late read's priority are exempt from
that cap, because a late read would otherwise wait for eight writes that may themselves wait for merges.
One count (``wr_held_cnt_q``) holds the writes with a grant or a request in flight. A granted answer moves
a write from one to the other, so only a refusal and a WR lower it, and the room flag (``wr_room_q``) is
registered from the count net of the cycle's changes, which keeps the compare out of the pick.

Real-time reads (with the RMW fills that inherit) and RMW fills whose parent holds the line come first
among the reads, and inheriting writes first among the writes. None of them is refused for the count of
taken lines. The other (general) lookups are picked in rotation, from a pointer per queue that moves past
every entry it picks, so a high entry is no longer passed over by lower ones. A general lookup that is
refused is marked. The pick then serves marked entries in rotation, from a second pointer, ahead of
entries never refused, and the first marked entry refused again becomes the waiting lookup. The waiting
lookup is picked at every turn of its queue, entries never refused fill the other turns, and marked
entries wait. After 4 refusals of the waiting lookup no other general lookup is picked until it is
granted. Holding the marked entries keeps their second pointer in place, so they become the waiting
lookup in rotation order, and a marked read is overtaken at most once by each other read entry and by
one write between two of them. The
refusal that marks an entry never makes it the waiting lookup, so a request already in flight when the
waiting lookup is granted cannot take its place.

For timing, the fresh and the marked pools are picked side by side and one pick is chosen after, so the
reduction of every mark into ``refused_any`` does not feed the isolate of the lowest candidate. Each
pointer is held as a mask of the entries at or after it, and the pick is registered one-hot and turned
into the next mask in the following cycle. The lookup order is the same as with encoded pointers. The
state after 4 refusals is kept in a flag that is set with the refusal that reaches the count, so the
count's compare does not feed the pools. Each isolate of the lowest candidate takes the OR of the
candidates below every entry, formed in doubling steps, in place of a borrow chain.

The cap must not keep the waiting lookup out for good. Early sub-word writes can fill it while they wait
for older reads of their lines, and if those reads are marked, they are held while a lookup waits. A
waiting write that the cap keeps out is never asked, so its wait never ends (``unit_txq_lookwait``
builds this with the waiting write locked by a forward copy while the sub-word writes ask). Two rules
prevent it. While a write waits, other general writes are picked only while the waiting write has a
request in flight (``wait_flight_q``). Each of them was picked with room counting the waiting write's
request, so after its answer at most seven other writes hold the cap and the waiting write is picked at
its next turn. Inheriting writes can still fill the cap, but they exist only while a real-time read is
late, and their older reads are asked as real-time. The marks of writes count toward ``refused_any``
only while the cap has room. Otherwise a marked write that the cap keeps out would hold back every
lookup never refused, including the older reads that the writes holding the cap wait for, which then
could never issue. Those reads hit the lines that their writes hold, so they are granted when asked.
The write kept out is asked again once one of the writes holding the cap issues. That write waits for its
older reads, each within its own worst wait, and then for write mode, which aging gives it within one
read turn once it is aged (section "Read and write turns"). A run of due real-time reads, during which
the turns are off, can put that off, as it can for any write.

While CFG.ECC_EN is 0 no entry is a candidate, and every mark and the waiting lookup are cleared, so none
outlives its entry. The cache drops every request while ECC is off, so a lookup in flight when ECC_EN is
cleared is lost, and its entry keeps waiting. ``ard_csr`` therefore takes a write that clears ECC_EN only
after ``traffic_idle`` (queues, insert registers, ECC requests, command pipeline, data in flight and dirty
ECC lines) and the flush and initialization flags have shown an idle data path for eight cycles, and ECC_EN
is set only before initialization. The eight cycles cover the registered terms and the write-backs that the
cache starts by itself while more than 12 lines are taken, each of which follows the previous one's WR
while that WR's data is still due.

A sub-word write needs read-modify-write. ``ard_qos`` flags it and admits it only while three read entries
are free. ``ard_txq`` inserts it as a new entry, never as a merge, and in the same cycle writes its fill
into a read entry with kind INTERNAL and the parent's write-entry index as payload. The only other read of
kind INTERNAL is a scrub read, which ``ard_ecc`` tags with bit 6 of the payload set, and ``ard_txq_ecc``
takes every INTERNAL entry with that bit clear for an RMW fill. The fill takes the
parent's youngest older write as its dependency, which orders it as if it had been inserted just before
the parent. The fill uses the read free pointer, so the read insert is held in a cycle in which the
sub-word write can go (``rmw_block``). While the same-line rule holds the write (``wr_line_waits``), reads
of every port are inserted ahead of it, and the write keeps its place. With ECC on a write that cannot
merge is also held while an unissued write to its data line is queued (ECC write-backs excepted), so a
read waits for at most one write and an RMW fill never waits for an older write. A write that issues in
the same cycle no longer counts. The write queue does not report itself empty while a write is held for
its line, in the insert register or in a hold register of ``ard_qos`` (``qos_wr_hold_busy``), so a drain
waits for that write too. The request term carries every
condition of the sub-word write's insert, so the fill's fields and the pointer move only for a write that
goes. An ECC
fill waiting at the read insert goes ahead of a sub-word write (``rd_ins_fill``), because the write may be
held by the same-line rule behind a write whose ECC line needs that fill. With ECC on the parent asks for its
line as soon as its fill has no RAW dependency (``wq_early_q``), and the fill asks only once the parent holds
it (``parent_ok_q``, registered from the parent's grant). The fill therefore always hits a taken line and is
never refused, and the line stays pinned from the parent's grant to its check bytes, across the fill's RD.
The parent is the only pinned entry that may wait for an entry without a line (an older read of its line),
and at most eight such writes hold lines, so at least four taken lines are released by reads and
write-backs. The parent stays locked until ``ard_dp`` reports the merge (``dp_rmw_done``), which
makes its mask full and sets the poison bits of words whose fill was uncorrectable and which the parent
did not write whole. A later merge that covers a word clears its poison. An entry with a poisoned word is
never a forward source, so a read of it waits for the WR and gets SLVERR from the DRAM copy.

A port read that waits for its check bytes is not due, so it cannot hold its bank against the fill it
needs. ``ard_qos`` reports such reads as late (``qos_rq_late``), and the queue makes the ECC fill of the
line that a late read is pinned to due, two cycles later. The write-back that a due fill waits on is a due
read's blocker like any RAW-blocking write (design review rows 5 and 6). Only that line's fill inherits,
so two due fills of different rows cannot close each other's row.

A late read that waits for a write has not asked for its check bytes, and it passes its priority to that
write all the same. The scheduler exports the writes that inherit (``sch_wq_due``), and ``ard_txq_ecc``
marks, one cycle later, every RMW fill whose parent is among them. Such a fill is treated as a late
real-time read. Its line is looked up first among the reads and as a real-time request, so it may take
one of the four lines kept for real-time reads. The ECC fill of its line becomes due as for a late read,
and the fill itself is due (through ``txq_rq_fill_due``) once its check bytes are valid. An inheriting
write is held back from the scheduler's due rules while it waits for its ECC line or its merge
(``txq_wq_ecc_wait``), so it cannot hold its bank against the RMW fill or the ECC fill that it waits for.
Its line is looked up first among the writes.

An inheriting write may itself wait for older reads of its line. ``ard_txq_dep`` keeps, for each write,
the mask of read entries older than it on its line, and ORs the masks of the inheriting writes into a
register. One cycle later those reads are handed to ``ard_txq_ecc`` as real-time and late reads, so they
are looked up first as real-time requests and the fill of their line becomes due, and they reach
``ard_qos`` through ``txq_rq_fill_due`` once their check bytes are valid, so the scheduler treats them as
due. The same marks act with ECC off, where the reads are due at once.

Scrub write-backs are never merge targets or forward sources. A stale one is masked by
``ard_dp``, so the queue treats it like any other internal write.

Sequential reads with ECC on
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In ``top_ecc_util_seq`` four ports read 64 B lines in address order on the interleaved map, with per-bank
refresh. One ECC line covers eight data lines, so one read in eight needs a fill. A port holds at most four
unfinished bursts, so the four ports keep 16 reads in flight, the data of two ECC lines. A read asks for
its check bytes only after its insert, so every fill is on the path of the reads behind it. The fill goes
to the ECC region's row in a bank where the data stream has its own row open, and it needs a PRE, an ACT
and a RD before its data reaches the cache. The table gives the idle causes of the counters over the case's
25,000-cycle window, before and after the change described below. The case prints only the utilization,
and the split was read from the counter categories of ``ard_csr`` over the same window.

.. list-table:: Data-bus cycles of ``top_ecc_util_seq``, seed 1, in the simulator
   :header-rows: 1
   :widths: 40 20 20

   * - Category
     - Before
     - After
   * - Read data (the utilization)
     - 44.1%
     - 72.5%
   * - Refresh
     - 15.9%
     - 8.5%
   * - Command bus
     - 39.8%
     - 18.9%
   * - Bank conflict
     - 0.3%
     - 0.1%
   * - Mean cycles from a fill's insert to its PRE
     - 71.5
     - 8.1
   * - Mean cycles between successive fills
     - 81.7
     - 49.7

The command-bus cycles are those in which reads with an open row wait for their check bytes. Refresh
cycles are idle cycles inside a REFPB window, which the counters charge to refresh ahead of every other
cause. With ECC off the other banks cover those windows, and with ECC on they fall into the same fill
waits.

Most of the wait was a fault of the row picker. It held a miss's PRE while any entry hit the open row of its
bank. The reads of the data stream in that bank were such hits, but they were not ready, because they waited
for their check bytes, often from the very fill that needed the bank. The fill's PRE then waited until
other fills had made those reads ready. Now only a ready hit holds a bank against a ready miss, and a due
or aged miss may still close it as before. A hit that is not ready can now lose its row to a ready miss.
With ECC off these are mainly reads that wait for a write and writes that wait for their data
(``top_util_rand`` measured 67.3% after the change, against 67.1% before).

The rest is the latency of a fill that 16 reads in flight cannot hide. A fill takes about 50 cycles from its
insert to the ready flags of its reads (the precharge timers of the data row, then RPPB, RCD, the read
latency and the fill pipeline), against 32 cycles of data per ECC line. Only fills requested ahead of the reads that need
them, or ECC lines placed away from the banks of the data stream, would shorten it.

Read and write turns
--------------------

The column picker serves one direction at a time. It enters write mode at the high watermark, when no
read is ready on an open row, or when a read waits for a write that can issue, and it leaves write mode
at the low watermark or when no write can issue. Aged entries add turns, whose rules the interface
specification gives (section "Aging and outstanding reads"). ``turn_q`` counts the cycles since the last
change of direction up to 64, and ``short_q`` marks a turn that began because the direction left had
nothing to issue, which counts as complete at once. ``aged_rd_q`` and ``aged_wr_q`` show that an aged read
or write is ready on an open row, not in the picker and not held by the column hold of its bank. They are registered in the same stage as the
other direction summaries, so the turns add no logic in front of the pick.

.. list-table:: Turn rules of the column picker
   :header-rows: 1
   :widths: 20 50 30

   * - Rule
     - Condition
     - Effect
   * - Aged read
     - Write mode, ``aged_rd_q``, turn complete
     - Leave write mode
   * - Aged write
     - Read mode, ``aged_wr_q``, turn complete
     - Enter write mode
   * - Turn kept
     - Aged entry of the current direction, turn not complete
     - The watermarks, the drains and a read that waits for a write do not change the direction

The turn is 64 cycles, longer than every turnaround of the three timing sets, so a turn issues at least
one command once its turnaround has passed. A switch after the commands in flight alone, with no turn,
would alternate single commands. It can also stop both directions: with an aged read and an aged write
waiting, the direction would change back before WTR or RTW had passed, and neither picker would find a
legal entry. In ``top_util_rand`` (seed 1, simulator) the mean read latency of seven of the eight ports
is above 600 cycles, far past the reset AGE of 256, so aged entries of both directions wait in most
cycles, and such a switch would also cut up the batches that the watermarks build. A turn that began for lack of entries counts as
complete, so that a run of aged reads that each need a row cycle of one bank does not pay a whole write
turn for each read. ``unit_schbnk`` (phase aged_chain) runs 32 such reads under a write stream at the
200 MHz set.

``ard_sch`` switches the turns off with ``sch_aged_off`` while an entry is due, while a write inherits a
late read's priority, while a real-time ECC write-back counts as due, and while a late read meets a write
drain. The last two cases cover a refused real-time lookup, whose write-back may wait for one turnaround
into write mode only. A turn kept for an aged read could otherwise hold read mode against that
write-back for 64 cycles. The refusal count that marks a refused lookup is not visible in the scheduler,
so every drain with a late read counts. The write-back counts as due only while it can issue (section
"Real-time read bound"), so a refresh of its bank does not keep the turns off.

An aged miss closes a row with ready hits unless the row was opened for one of those hits and that hit
is aged (``bank_aged_own``). ``ard_sch`` keeps one owner bit per queue entry (``ent_own_q``). The bit is
set by the entry's own ACT (``ent_act_hit``) and cleared by its column command, when the entry leaves the
queue, or when the entry stops hitting an open row because a PRE, PREA, REFAB or REFPB closed its bank.
The bit is set from the ACT's bank event, so it reaches the registered bank summary in the same cycle as
the entry's hit flag, and ``bank_fresh`` keeps every PRE of the bank out until then. Two aged entries of
one bank would otherwise close each other's row at the 200 MHz set, where RAS (9 cycles) is shorter than
the write-to-read turnaround and the pick, and neither would issue (``unit_schbnk``, phase aged_chain).
Only the owner keeps the row, because when several ports keep reading one open row some of their hits
are always aged, and those hits would hold the row against the miss for as long as the load lasts. The
bit is cleared when the row closes, so that an entry never owns a row that another entry reopened.

The column picker holds the hits of a bank that holds an aged miss that can issue, while the bank is open
and no aged owner hit keeps its row (``bank_aged_miss``), as it does for a due miss (section "Real-time
read bound"). Every RD to a bank restarts its precharge timer with B + RTP, which is longer than the
max(B, CCDL) between two RDs, so without the hold the miss's PRE never becomes legal while a stream of
hits lasts. Due entries, writes that a due read waits for and the row's owner are not held. An owner may
be an entry that is not aged, for example a low-latency write that the row pick put ahead of the aged
miss by direction. If its own column command were held, the miss would close its row after RAS and the
owner would win the next ACT again, over and over. Held entries do not count as available when
the picker chooses the direction and the rank, as for the due hold, and they do not count for the aged
turns, which would otherwise turn the direction for an entry that cannot issue. ``top_util_rand`` (seed 1, ``make test``
in the ``.ci/run`` on commit a68da37) gives 70.4% in the simulator and 69.8% in Verilator with the owner
rule and the hold, against 69.4% and 70.2% on commit b04bdba before them.

Row pick
--------

Each rank's row sub-controller chooses one PRE or ACT per cycle in two stages. Stage one takes the entry
with the highest key in each group of eight, and stage two the highest of the group winners. The key ranks
due entries first, then aged and low-latency entries, then the preferred direction, then age. The winner
is registered and offered to the bank unit in the next cycle. The two stages see the effect of an issued
command on its bank and on its entry's hit flag only one and two cycles after the issue, so without a
further rule they offer that command again in the cycles that follow, and the bank unit refuses it. Two
entries are therefore kept out of the picks:

- the entry whose PRE or ACT issued in the previous cycle, out of stage two, whatever its class
  (``row_taken``, decoded by ``ard_sch`` from the bank events);
- the entry whose PRE or ACT is being offered, out of both stages, while it is in the lowest class, which
  is neither due, aged nor low-latency.

An offered command can still be refused, most often an ACT chosen on the look-ahead of its bank timers,
which does not yet show the RRD or RPPB of the command offered just before it. A command that is withdrawn
in its issue cycle counts as offered too. A refused or withdrawn command of the lowest class loses the
next two offers and is picked again from the third cycle. An entry that is refused again and again ages
within ``AGE`` cycles and is then no longer kept out, so it cannot starve. A due or aged entry is kept out
only in the cycle after its own command issued, so the order of due and aged commands, the pick-pipeline
term of the bound below and the aging bounds of the interface specification (section "Aging and
outstanding reads") are unchanged. The one delay is the ACT of a due miss after its own PRE, which is
offered no earlier than 3 cycles after the PRE. That costs nothing while RPPB is at least 3, as in every
timing set of the test plan. A command that takes a cycle freed this way passes the same bans and bank
checks as in any other cycle, and the precharge-activate term already allows a full FAW wait behind
other activates.

The rule matters when every read needs a PRE and an ACT of its own, as with four ports that stream through
the same banks in different rows. Each 64 B read then needs 2 row-command cycles within the 4 cycles of
its data. Without the rule every issued ACT is offered once more and then leaves an empty cycle, and some
PREs are offered again or come back as an ACT to the bank just closed, so the row slot falls behind the
data bus. ``make test`` measures 94.5% of data-bus cycles in both ``top_util_seq_streams_k26`` and
``top_util_seq_streams_k20`` (96.1% outside the RFCAB of the window's two refreshes, seed 1, the
simulator and Verilator alike). In phase util of ``unit_schbnk`` the four streams give 100.0%, and fewer
than 1 row offer per 100 reads repeats a command issued in the two cycles before.

Real-time read bound
--------------------

A real-time read counts its deadline from its insert into the read queue. Until then it is ordered like any
other entry. When its age reaches the port's programmed deadline it becomes due. A due read is picked ahead
of everything else. While it waits, no new WR is issued except its blocker and the ECC write-backs of
real-time lookups that can issue, and a refresh goes ahead of it only at the postponement limit. Once
the read can issue, no PRE or ACT is issued to its bank on behalf of an entry that is not due, and no such entry takes a
column command on its bank while the read misses its row. A due read that waits for another entry holds
no row, so the entries it waits for, and their ECC fills, can take its bank. Its row is held for it by the
write it waits for, which inherits its priority, once that write can issue.
The bound for one 64 B real-time read, from the AR handshake to its last R beat, is the sum below. Each
term is the worst case of one event, and the events are taken to follow one another, so the sum is an
upper bound.

These rules hold from the cycle after the read becomes due, which is the cycle after ``qos_rq_due`` is
first asserted for it, and the row rules from the cycle after it can issue. An entry can issue from the
first cycle in which it is due and ready, and ``ard_sch`` counts it so until it issues or stops being
due, because after that its ready flag drops only for a forward copy lock or for the read hold after a PHY
fault, and both end by themselves. The same holds for every other due entry that the bank summaries of
``ard_sch`` carry: a due ECC fill or RMW fill (``txq_rq_fill_due``), a write that inherits a due read's
priority, and an ECC write-back of a real-time lookup while no refresh holds or occupies its bank. An
entry that cannot issue holds no row, because
what it waits for may need its bank (``unit_schbnk``, phases due_blocked_hold, due_ban, due_hold_lock and
rt_wb). The column picker counts a due write that could issue as available
for the direction through a copy lock, so that short locks do not turn the direction back to reads.
A row sub-controller registers its chosen command one cycle before the bank unit issues it, so the
choice sees the due summaries and the refresh flags of the cycle before the issue. In the issue cycle the
command is therefore checked once more against the current state and withdrawn if it is one of the
following:

- an ACT to a bank that the rank's refresh needs while ``ref_req`` and ``ref_urgent`` are set,
- a PRE or ACT for an entry to a bank that holds a due hit that can issue on its open row, or, for an
  entry that was not due when chosen, to a bank that holds a due miss that can issue,
- a refresh command below the postponement limit to a bank that holds a due entry.

A withdrawn command is not offered to the bank unit, and the sub-controller chooses again in the same
cycle with the new state. An urgent refresh therefore waits only for rows opened before ``ref_urgent``
was set. A withdrawn command of the lowest class is kept out of the next two offers, as a refused one is
(section "Row pick").

An entry held back by a due read's ban is left out of both stages of the row pick, so the rank's row
command is chosen from the other entries as if the held-back entries were not queued. When an entry of
another bank is the only ready entry of its rank that the row pick may choose (its PRE or ACT allowed
by the bank timers and by the open-row rule of the interface specification, section "Aging and
outstanding reads"), and its rank has no refresh and no power-state request, its PRE or ACT is in its
slot within the 4 cycles of the pick pipeline (``unit_schbnk``, phase ban_others).

The column picker holds every entry that is not due from a bank that holds a due miss that can issue
(``bank_due_miss``), from its first stage in the cycle after the read becomes due and ready. Without the
hold, a stream of hits to the open row would restart the bank's precharge timer with each RD and push the due read's PRE out again and
again. A column command that the first stage chose in the cycle the read became due, or earlier, still
issues. Picks are spaced by one burst, so at most one of them issues after that cycle, which the term for
column commands already in the pipeline counts, and the PRE then waits for at most one write recovery,
which the precharge-activate term takes. Entries held this way do not count as available when the picker
chooses the direction and the rank, so a rank whose only ready hits are held gives way to the other rank.
Entries held for a refresh at its postponement limit still count, because an aged write among them must
still turn the direction after 64 cycles (interface specification, section "Aging and outstanding
reads"). The column hold for an aged miss (section "Read and write turns") holds no due entry and no
write that a due read waits for, so it adds no term.

The hit flags of the queues show a new row two cycles after its ACT reaches the slot, and the registered
bank summaries one cycle later. The first stage of the row pick takes no PRE for a bank activated in the
last two cycles (``bank_fresh``), and from the third cycle the ban on a bank with a due hit applies. The
second stage drops a group winner that the first stage picked as an ACT if its bank has opened since,
instead of sending it as a PRE. No PRE for an entry therefore issues in the four cycles after an ACT to its
bank. Without this, such a PRE could close a row just opened for a due read before its hit was seen, and
two due reads of one bank could take the bank from each other without end. Of two due reads of one bank
that can issue, the first whose row is opened keeps it until its RD.

A row command that issues in the cycle the read becomes due was chosen before, and the bound takes the
bank as that command leaves it. Each such state needs at most one precharge-activate. A hit whose row is
closed reopens it in RPPB + FAW + RCD, and a closed bank that is given another row can serve the read
after RAS + RPPB + FAW + RCD (59, 41 and 21 cycles at 575, 400 and 200 MHz), both below the
precharge-activate term. An entry that becomes due in the cycle its own row command is chosen can lose
that command to the check, because its due flag reaches the bank summaries one cycle before its pick key.
It is chosen again in the next cycle. That cycle is counted in the precharge-activate term, whose write
recovery part is not paid in this case because the withdrawn command was already legal.

.. list-table:: Terms of the bound (cycles, test plan's timing set)
   :header-rows: 1
   :widths: 40 30 10 10 10

   * - Term
     - Formula
     - 575 MHz
     - 400 MHz
     - 200 MHz
   * - Front end, AR handshake to insert
     - split, 2k - 1 takes of other ports, its own take, insert (k ports real-time)
     - 2 + 2k
     - 2 + 2k
     - 2 + 2k
   * - Deadline
     - DEADLINE register
     - D
     - D
     - D
   * - Pick pipeline and slot after becoming due
     - two pick stages, slot, register
     - 4
     - 4
     - 4
   * - Column commands already in the pipeline
     - 2 x max(B, CCDL)
     - 8
     - 8
     - 8
   * - One refresh
     - RFCAB (RFCPB in per-bank mode)
     - 162 (81)
     - 112 (56)
     - 56 (28)
   * - One precharge-activate
     - (WDLAT + B + WR) + RPPB + FAW + RCD
     - 65
     - 47
     - 27
   * - One write-to-read turnaround
     - WDLAT + B + WTRL
     - 17
     - 13
     - 10
   * - One rank switch (two ranks only)
     - B + RKRD
     - 6
     - 6
     - 6
   * - Read latency to the last beat
     - RDLAT + B - 1
     - 20
     - 16
     - 12
   * - Return path
     - tag, decode, return buffer, R
     - 5
     - 5
     - 5
   * - **Total, ECC off, one outstanding real-time read, one real-time port, two ranks**
     -
     - **D + 291**
     - **D + 215**
     - **D + 132**
   * - **Total, ECC off, one outstanding real-time read, one real-time port, one rank**
     -
     - **D + 285**
     - **D + 209**
     - **D + 126**

The precharge-activate term takes the write recovery (WDLAT + B + WR), which exceeds the remaining RAS at
every operating point, then RPPB, a full FAW wait and RCD.

The totals are for one port programmed real-time (k = 1). Each further real-time port adds 2 cycles to
the front-end term and to every total. At the insert arbiter a real-time read can lose the class turns
to the other k - 1 real-time ports, round robin, and the aged turn before each of its k class turns. An
aged real-time port takes aged turns as well, which only shortens its wait, so the term covers the aged
turns and the class rotation together. The unit bench case of k real-time ports asking in one cycle
beside aged ports checks that each is taken within 2k takes.

The front-end term holds while the port has at most four real-time reads outstanding, because four read
entries are kept for real-time reads and each port has a quota of four return-buffer lines. With ECC on
and off, every other read leaves what the real-time reserve lacks, and with ECC on ECC fills have a
reserve of their own (section "Queues with ECC on"), so a real-time read below four held never waits at
its port for an entry, and nor does its ECC fill. The term also needs a
free slot in the port's burst table at the AR handshake, which the interface specification gives to a port
with at most four unfinished bursts. A slot and the line positions of a burst are freed when the burst
finishes, even while an older burst of the port still waits, so no wait in the AR FIFO is added.
The term also takes the read insert to be free. With ECC on, a sub-word write at the write insert holds
the read insert only in the cycle in which it is taken. It does not hold reads while the same-line rules
hold it.

The turns of aged entries (section "Read and write turns") add no term. They are off while an entry is
due, while a real-time write-back counts as due, while a write inherits a late read's priority, and while
a late read meets a write drain, so from
the cycle the read is due the direction follows the rules of this section alone. A late read that is not
yet due waits for its ECC fill, which is due, for a write, which inherits, or for its lookup, whose
refusal raises the drain. A turn that began earlier leaves at most the column commands already chosen
and one turnaround when a due entry ends it, which the pipeline and write-to-read terms count as for a
switch at the watermarks.

Column commands to the banks of a refresh at the postponement limit are held, so that a stream of row hits
cannot keep the refresh waiting. A due read that hits the open row of such a bank is let through within RC
of the row's ACT, because the refresh has to wait for the row's RAS anyway. Its RD then comes RCD after its
ACT, inside the row's RAS, and the refresh closes the row only after the RD. Column commands do not extend
that window, so even a run of due hits delays the refresh by at most RC + B + RTP and the pick pipeline from
the ACT, after which the hold applies to every entry again. A hit on a row opened earlier is held as before,
and the refresh closes it at once. A refresh can still close a row that was just opened for the due read
when a blocking write's WR and turnaround push the RD past RAS. The read then pays the remaining RAS or
write recovery, RPPB and RCD once more, which the precharge-activate term covers, because the first activate
of that row is not counted anywhere else.

A due read passes its priority to the write it waits for and, one step per cycle, to the older same-line
writes that write waits for. A late read that waits for a write does the same before it asks for its check
bytes. No other write inherits, so a write that blocks some other read never holds the due read's bank
open. The reads of the line that an inheriting write waits for, because they are older than it, inherit
one cycle later. They are looked up as real-time reads, the ECC fill of their line inherits the deadline,
and they are due once their check bytes are valid. With ECC on, a write that inherits and waits for its RMW merge passes the priority on to its RMW
fill. The fill is then looked up as a real-time read, the ECC fill of its line inherits the deadline as for
a late read, and the fill is due once its check bytes are valid. The write itself counts as due only once
it has its ECC line and its merge, and it holds its row only once it can issue, after the older reads of
its line. It therefore never holds its bank against the fills that it or those reads wait for. From the
entry that first needs the row after such a wait, the chain holds the row hand to hand: the next entry is
ready one cycle after the issue it waits for, the withdrawal in the issue cycle sees it, and B + RTP or
WDLAT + B + WR after a RD or WR keeps any PRE out meanwhile. A row that an entry which could not issue
left open, and which others closed, is opened again once, which the precharge-activate term counts.

Further terms are added for the cases below.

.. list-table:: Additions to the bound (cycles)
   :header-rows: 1
   :widths: 40 30 10 10 10

   * - Case
     - Formula
     - 575 MHz
     - 400 MHz
     - 200 MHz
   * - Each further outstanding real-time read ahead of it (N - 1 of them)
     - precharge-activate, plus that read's own additions from this table
     - 65
     - 47
     - 27
   * - A blocking write to the same line
     - WDLAT + B + WTRL
     - 17
     - 13
     - 10
   * - ECC on: one ECC fill
     - 12 + 4 + precharge-activate + RDLAT + B
     - 102
     - 80
     - 56
   * - ECC on: a write-back that the fill waits on
     - precharge-activate + WDLAT + B + WTRL
     - 82
     - 60
     - 37
   * - ECC on: the blocking write is a sub-word write (two ranks, one rank in parentheses)
     - 8 + RMW fill + 7 + merged write, as derived below
     - 225 (219)
     - 179 (173)
     - 129 (123)
   * - ECC on: a line past 12 still dirty after its late read (per-bank refresh in parentheses)
     - 17 + 10 x PA + RFCAB + RTW + 2 x max(B, CCDL), PA the precharge-activate term
     - 849 (768)
     - 617 (561)
     - 358 (330)
   * - ECC on: reads of the line older than the blocking write (K = 47 of them)
     - 1 + (K - 1) x max(B, CCDL) + RTW
     - 197
     - 195
     - 192
   * - ECC off: reads of the line older than the blocking write (K = 63 of them)
     - 1 + (K - 1) x max(B, CCDL) + RTW
     - 261
     - 259
     - 256
   * - ECC off: further writes of a same-line chain ahead of the blocking write (31 of them)
     - 31 x (1 + max(B, CCDMW))
     - 527
     - 527
     - 527
   * - ECC on: ECC write-backs of real-time lookups (the two write-back buffers)
     - RTW + 2 x max(B, CCDMW) + (WDLAT + B + WTRL) + 2 x PA
     - 191
     - 149
     - 103

An ECC write-back of a real-time lookup passes the write bar of due reads, counts as due for its row and
turns the column picker to writes as a write that a read depends on does, so that the refused lookup is
not kept waiting by the due reads of other ports. A due read can therefore
wait for the WRs of both write-back buffers, with one read-to-write and one write-to-read turnaround, and
the precharge-activate of each where it misses in the read's bank, which the row for real-time
write-backs counts. The testbench's bound checkers add it to every read with ECC on.

The write-back counts as due, and as a due read's blocker, only while it can issue. ``ard_sch`` keeps a
flag per bank (``ref_busy_q``) that is set by the REFAB or REFPB that covers the bank (every bank of the
rank, or the bank and its pair bank in the organizations that pair banks) and cleared when the bank's
own row timers allow an ACT again (``bnk_rowtmr_soon``). A write-back whose bank has this flag or is
held for an urgent refresh (``ref_hold``) is left out of both. A write-back that cannot
issue would otherwise bar every other write for the whole refresh and leave the column bus idle. The
flag is also taken from the refresh command's bank event in the cycle of that event, because the
registered flag follows a cycle later, and an early refresh issued just as the write-back became due
would end write mode for nothing. The flag clears on the row timers rather than on the ACT look-ahead,
which also waits for RRD, FAW and the power state, none of which the refresh sets. The refresh is already
a term of the bound, in B0 and in the row for a line past 12. When the write-back counts again, at most
the two column commands already chosen go ahead of it, and with two ranks the picker may be in write mode
on the other rank, so it pays a rank switch (B + RKWR) in place of the read-to-write turnaround, which is
shorter at every timing set. An ACT of another entry to its bank chosen in the cycle the flag clears is
withdrawn in its issue cycle, because the write-back's due miss has reached the bank summaries by then.
That costs one cycle, within the precharge-activate term, whose write recovery part a refreshed bank does
not pay. The bound is therefore unchanged.

A due read that can issue and whose row is open keeps its bank against every other due read until its
RD, so a further read of the same bank waits for the whole service of the read ahead of it. That includes the read's own
additions (its blocking write, the older reads of its line, a write chain, and with ECC on its fill and
sub-word terms), and then the write recovery or the rest of RAS, RPPB, a FAW wait for ACTs to other banks,
which are not held, and RCD. The bound checker of the testbench adds this term: for each further
outstanding real-time read one precharge-activate and that read's own additions, and where a case cannot
tell which of its reads are ahead, it takes each of them to carry the additions of the read it checks.
The formal harness still adds only RAS + RPPB for each other due read, which is tighter than this term.
The four-entry queues of the harness cannot hold a blocking chain ahead of a due read, but a write of
the harness can wait for one older read of its line, so the proof meets a due read whose blocker cannot
issue until that read, marked due through the blocker, has issued.

The ECC fill term counts 12 cycles of pipeline around the fill (the lookup request, two lookup stages,
the internal request register, the insert arbiter and the insert, then the fill beat register, the cache
write, the full flag and the ready flag of the read) and the 4 cycles of the fill's own pick and slot.
At most 12 lines are taken, apart from lines held by writes that inherit a late read's priority (section
"ECC cache"), and the other lines are clean and pinned only by real-time reads. A real-time read therefore
finds its line cached or a clean line that it can allocate, except after a line past 12 has served its
late read and is still dirty. Its write-back starts in the next free lookup slot, and the refused real-time
read sets the cache's refusal count to its maximum, so the scheduler drains writes from 6 cycles after that
refusal. The write-back waits at most for one turnaround into write mode, a refresh, and ten
precharge-activates: the eight granted general writes and the other write-back buffer ahead of it, which
are the only ready writes that are not inheriting, and its own. Inheriting writes ahead of it belong to
other late reads, whose own terms count them. The copy, request and insert take 5 cycles and the pick
and slot 4 plus the column commands already chosen, which gives the new term. Its fill can still wait for the write-back of its own line, when the line is
cached with only part of its check bytes valid while that write-back is outstanding. The read waits for
at most that one write-back, which inherits its priority and is counted in the write-back term.

With ECC on, a write that cannot merge is held at insert while an unissued write to its line is queued,
so exactly one write can stand ahead of a real-time read, and the blocking-write terms count it. A held
port write waits in a hold register of ``ard_qos`` (section "Write hold") and enters the write queue only
through the insert check, so the hold register does not change that count. The drain that a held write
raises ends at every due entry, as the ECC write-back drain does, so it adds no term. With ECC
off a new write is held only while a read of its line waits for a write. Writes that entered before any
read of the line waited, for example while the line's reads were forwarded, can then stand ahead of the
real-time read as a longer chain. Port writes may use all 32 write entries with ECC off, so at most 31
writes stand ahead of the blocking write. They inherit the priority one step per cycle, and none of them
waits for a read, because a read of the line that waits for a write stops the chain from growing. Each
issues on the open row at most max(B, CCDMW) after the one before it (masked writes to one bank), which
gives the ECC-off chain row.

The blocking write cannot issue before the reads of its line that are older than it. They inherit the
priority (one cycle for the mark), share the ECC line of the real-time read, whose fill the ECC fill
term counts, and share its row, so each adds one column command, and the write follows the last of them
after RTW. With ECC on at most 48 read entries hold reads other than ECC fills (every grant leaves the
fill reserve's shortfall), and one of them is the real-time read itself, so K is at most 47. For a
sub-word blocking write its own RMW fill holds one more, so K is at most 46, and the read-to-write
turnaround is already in the merged-write step. Its share, 1 + 46 x max(B, CCDL) = 185 cycles, is below the
row above, which therefore covers both kinds. With ECC off the same marks act and the reads are due at
once. There are no reserves, so K is 63, and the reads come before the oldest write of a chain, so the two
ECC-off rows add up.

With ECC on, a sub-word blocking write cannot issue before its RMW fill has read the line and the fill
data is merged, and the RMW fill needs the check bytes of the shared line first. The term for it is the
sum of the steps below, which follow one another.

.. list-table:: Blocking sub-word write with ECC on (cycles)
   :header-rows: 1
   :widths: 40 30 10 10 10

   * - Step
     - Formula
     - 575 MHz
     - 400 MHz
     - 200 MHz
   * - Inheritance: the scheduler's chain register, the write's lookup (pick on its next turn, request, two
       stages, answer) and the fill's parent-granted register
     - 8
     - 8
     - 8
     - 8
   * - RMW fill from its ready flag to its last beat: pick and slot, column commands already chosen, one
       precharge-activate, one write-to-read turnaround, one rank switch (two ranks only) and the read latency
     - 4 + 2 x max(B, CCDL) + precharge-activate + (WDLAT + B + WTRL) + (B + RKRD) + RDLAT + B
     - 121 (115)
     - 95 (89)
     - 68 (62)
   * - Merge: beat register, decode, merge FIFO, merge report, unlock, and two cycles to enter write mode
     - 7
     - 7
     - 7
     - 7
   * - Merged write to its WR: pick and slot, column commands already chosen, one read-to-write turnaround
       and one precharge-activate
     - 4 + 2 x max(B, CCDL) + RTW + precharge-activate
     - 89
     - 69
     - 46

The check bytes of the RMW fill come from the ECC fill of the shared line and the write-back that it may
wait on, which the two ECC terms above already count. They take the place of the real-time read's own fill
and write-back, because the ECC fill leaves every check byte of the line valid and the merged write
rewrites all of them, so the read finds its check bytes valid when it is looked up after the WR. That
lookup takes at most 7 cycles from the WR, which the blocking-write turnaround (10 cycles or more) hides.
The merged write holds the shared line from before its fill's lookup until its check bytes are written,
so the line cannot be evicted between the fill's RD and the merged write.
A row closed again between the RMW fill's RD and the merged write's WR (by an aged entry or a refresh) is
opened once more, which the second precharge-activate covers.

The ``top_rt_*`` cases of ``make test`` check every real-time read against this bound, computed in the
testbench from the programmed set, at deadline 0 and 128, with one and two ranks, all-bank and per-bank
refresh, and at the 575 MHz and 400 MHz sets. The formal deadline proof of ``make formal`` covers the
scheduler and bank unit at one rank and four banks.

Wait at the insert
~~~~~~~~~~~~~~~~~~

The queue's aging bounds a read only from its insert, so the wait in front of the insert arbiter is
derived here. B0 is the total above at deadline 0 (285 cycles with one rank, 291 with two, at 575 MHz),
E the cost of one entry ahead (interface specification, section "Aging and outstanding reads"), L =
min(REF.LIMIT, 8), and RFC and I are RFCAB and REFI, or RFCPB and REFIPB in per-bank mode. Because the
owed count of a rank stays between -L and max(L, 1), at most R(T) = ranks x (L + max(L, 1) + ceil(T / I))
refreshes fall in a wait of T cycles. One of them is in B0.

- Q, the wait of a read from its insert to its last beat, is the least value with Q >= AGE + 64 x E + B0
  + (R(Q) - 1) x RFC.
- Q_w, the wait of a write from its insert to its WR, is the least value with Q_w >= AGE + 32 x E + B0 +
  (R(Q_w) - 1) x RFC.

Both hold for AGE of 127 or more, where they stay within the queue's wait saturation of 16,383 cycles, and
cycles in which the aging rules are off are added to them.

A port that presents a read is aged after AGE cycles. From then on it is offered whenever the shared
part of the read queue has an entry, given that its regulator and MAX_RD do not hold it and no internal
read waits. A take in which it is not offered goes to a real-time read within the reserve, which is a
class turn, so it leaves the aged pointer in place and makes the next take an aged turn. Among the takes
in which the port is offered, aged and class turns therefore alternate, and at most seven other aged ports
are ahead of it in the rotation, so it is taken at the latest at the 16th such take.

With ECC off, every entry queued when the port aged has left within Q. Entries that enter the shared part
after that are taken in takes in which the port is offered, and real-time reads within the reserve hold at
most four. If fewer than 16 such takes have passed by then, at most 19 entries are queued and the port is
offered in every later take, and the read insert takes one request per cycle unless it waits for a forward
copy in flight. The insert wait of a read with ECC off is therefore I = AGE + Q + 16 cycles plus the
forward copies that hold the read insert in those 16 takes, and a best-effort or low-latency read
completes within AGE + 2 x Q + 16 from its AR handshake. The unit bench measures the wait of AGE cycles
exactly at AGE 0, 1 and 4,095.

With ECC on, queued reads may first wait W_q for their check bytes, so the insert wait becomes AGE + W_q +
16 and a best-effort or low-latency read completes within AGE + 2 x W_q + 16. The shared part has 44
entries beyond the fill and real-time reserves, and held sub-word writes can keep up to eight RMW fills
that do not leave, which leaves 36 entries that free within W_q. RMW fills of sub-word port writes and
scrub reads take freed entries without a take of the read arbiter. They wait at the same threshold as the
port reads, so the port is offered in the cycle they are, but their number within W_q is limited only by
the write traffic and the scrub interval. The 16 read takes within W_q are therefore not shown with ECC
on, and neither is a bound for a sub-word port write, which is offered only while the read queue has an
entry for its RMW fill.

A port write is aged after AGE cycles of waiting while it has no write in its hold register. Returning
held writes go ahead of the write arbiter, take no write entry and are class turns. At most 9 holds exist,
and they can keep 9 write entries that do not leave within Q_w, so of the 32 entries less the 2 kept for
internal writes with ECC on, at least 21 free within Q_w, more than the 16 takes needed. A whole-word port
write therefore gets its B within AGE + Q_w + 16 after its last W beat reaches the arbiter, plus, if it
is held for its line, Q_w for the awaited write (which counts as aged) and 10 takes for the returns ahead
of it and its own, plus the cycles from the insert to BVALID.

.. list-table:: Waits at the insert (cycles, 575 MHz set, reset values AGE 256, REF.LIMIT 8, all-bank refresh)
   :header-rows: 1
   :widths: 40 30 15 15

   * - Quantity
     - Formula
     - One rank
     - Two ranks
   * - Refreshes in Q, R(Q)
     - ranks x (L + max(L, 1) + ceil(Q / I))
     - 21
     - 50
   * - Read wait from insert, Q
     - AGE + 64 x E + B0 + (R - 1) x RFC
     - 10,501
     - 19,685
   * - Read insert wait, ECC off, I
     - AGE + Q + 16
     - 10,773
     - 19,957
   * - Best-effort read, ECC off
     - AGE + 2 x Q + 16
     - 21,274
     - 39,642
   * - Refreshes in Q_w, R(Q_w)
     - ranks x (L + max(L, 1) + ceil(Q_w / I))
     - 20
     - 44
   * - Write wait from insert, Q_w
     - AGE + 32 x E + B0 + (R - 1) x RFC
     - 6,979
     - 13,113
   * - Write B after the last W beat, with a hold, before the insert-to-B cycles
     - AGE + 2 x Q_w + 16 + 10
     - 14,240
     - 26,508

With two ranks Q is above 16,383 at the reset values, so the read bounds of the second column do not
hold as derived. At AGE 4,095 with one rank Q is 14,664 (R 23) and a best-effort read completes within
33,439 cycles with ECC off.

Performance counters
--------------------

The counters sit in ``ard_csr`` and take their inputs from the units that know each cause. The PHY command
outputs give the column windows, the refresh and self-refresh windows and the command counts. The write data
beats give the masked bytes. ``ard_txq`` gives the empty flags of its two queues, and ``ard_sch`` gives one
registered bit that some queued entry has its row open. ``ard_axi`` gives, per port, the wasted read bytes of
each burst when it is split, and the read latency of each burst at its RLAST handshake. The latency is the
difference of a free-running 16-bit cycle stamp taken at the AR handshake, carried with the burst through
the AR FIFO and the burst slot, and the stamp at RLAST. A four-entry FIFO in each read port holds the stamps
of bursts whose last beat is on its way to R, which the output credits bound.

Every input is registered once. The next stage forms the category of the cycle as a one-hot vector, the
masked-byte count of the write beat, the sum of the eight ports' wasted read bytes and the real-time
comparisons, and registers them. The third stage adds them into the 32-bit counters, so no stage holds more
than one 32-bit add. All counters step on the same edge under one FREEZE, which keeps the categories and
CNT_TOTAL equal. The upper word of CNT_TOTAL steps from a flag set one cycle ahead of the lower word's wrap.

Refresh
-------

``ard_ref`` keeps, per rank, an interval timer, a signed credit counter and a rotation pointer. The credit is
the owed count of the specification. It rises by one when the timer expires and falls by one for each REFAB
or REFPB event from ``ard_bnk``, whose events reach the unit in the same cycle as the command reaches the slot
interface. The timers start on the first rise of ``seq_running`` after reset, rank 0 with a full interval and
rank 1 with half of one. A rank's SRX event on leaving idle self-refresh reloads that rank's timer and clears
its credit, and ``seq_ref_restart`` does the same for both ranks after a frequency switch, with rank 1 again
at half an interval. A quiesce and a repeated initialization leave the timers running.

A rank requests a refresh when its credit is above zero, or when it has no queued access and its credit is
above -L. The request is urgent once the credit reaches L and is above zero, and the row sub-controller then
serves it ahead of the rank's other row commands, within one interval. A request below the limit comes after
the rank's entries. It is served only while no entry waits in the banks it covers, or while those banks are
closed and the entry picked for a row command needs none of them, and never while a due entry waits in them. On
a rank with no queued access it is served as soon as the bank timers allow. In per-bank mode the rotation pointer
names the next bank pair and moves to the pair after the one that was refreshed. The pointer is not reset by
a restart of the count. The specification's per-pair window follows from the bound on the credit and the
strict rotation, so no per-pair state is kept.

Frequency switch and power states
---------------------------------

The frequency switch is a sequence in ``ard_seq``, which owns slot 0 of the PHY interface while it
runs. Admission stops through ``seq_running``, the same signal that holds accesses before
initialization, so bursts wait unsplit in the port FIFOs. The drain waits eight cycles for an insert
already granted to land, then for empty queues, an idle command pipeline, no read data in flight
(``phy_rd_idle``), no owed refresh and every rank awake (``ref_owed``). It then holds refresh
(``seq_ref_hold``), waits eight more cycles for a refresh already picked to issue, and takes the slots.
``ard_bnk`` reports ``bnk_quiet`` when every bank, rank and data timer has expired, and the sequencer
issues PREA and SRE only when it is set. ``ard_bnk`` decodes the sequencer's PREA, SRE and SRX like its
own commands, so its bank state and timers stay exact across the switch.

The timing-set load takes two cycles to reach the timer loads in ``ard_bnk`` (the active copy, then
the load registers), so the sequencer waits four cycles after the load before it counts SR of the new
set and issues SRX. XSR after SRX is kept by the rank's power timer in ``ard_bnk``, and the sequencer
resumes traffic when ``bnk_quiet`` is set again. ``ard_phy`` registers the handshake in both
directions, beside the slot register, and passes the acknowledge on only while its request stands, so
an acknowledge after a time-out is ignored. The request is raised two cycles after the last SRE, so the
SRE reaches the PHY first. The time-out count starts with the sequencer's own request, a cycle before the
request reaches the pins. When it expires the sequencer lowers its request and still watches the
acknowledge for two cycles, because an acknowledge that rises at the pins in the last two cycles of the
request reaches it only after its own request has fallen.

An initialization waits eight cycles for an insert already granted to land, then until the queues and the
command pipeline are empty, no refresh is owed, every rank is awake and ``ref_interval_near`` is clear. It
then takes the slots, and in the next cycle raises ``phy_init_start`` and loads set 0, so the last command
that ``ard_bnk`` placed reaches the PHY before the rise. ``ard_ref`` sets ``ref_interval_near`` when a
counting rank's interval ends from the previous cycle to two cycles ahead. Without it, an interval could
end between the take and the cycle in which the active copy holds set 0, and the next one would take the
previous set's length and could end again within the guard. The timers of the earlier commands ran in
the previous set, so a repeated initialization then keeps the slots for G, the longest distance of the
timing rules under set 0 (section "Refresh count" of the interface specification). Three register stages
form G from the active copy, and the sequencer takes G five cycles after the load, once the last stage
holds the value of set 0. The longest
distance of one earlier command is never more than G, whichever bank or rank timer counts it, and every
command after the guard is timed from set 0. The sequencer then gives the slots to refresh for the rest of
the PHY handshake. After the handshake it waits until no refresh is owed, holds refresh for eight cycles,
takes the slots and lets refresh go again, since ``ard_bnk`` places nothing while the sequencer owns the
slots, and starts the table once ``bnk_quiet`` is set. Before each command of the table the sequencer looks
at ``ref_owed``, and when a refresh is owed it gives the slots back until the refresh has issued and takes
them again as above. The first initialization after reset follows no command, so it has no guard.

Power states are decided per rank in ``ard_ref``, which already tracks the refresh credit that entry
and exit depend on. Its state (on, power-down, self-refresh) follows the PDE, PDX, SRE and SRX events
of ``ard_bnk``, so a request stays raised until the command is seen and a stale request is refused by
``ard_bnk``. The rank's row sub-controller in ``ard_sch`` issues the commands. An exit is its first
choice and the only one while the rank is down. An entry is its last choice, after refreshes and
idle precharges, and a self-refresh entry becomes a PREA while a bank is open. A PDE or SRE candidate
is withdrawn in every cycle in which the queue holds an access for its rank. The power request follows
the queue a cycle late, and an entry can wait several cycles to become legal, so without the withdrawal
a rank could be entered over a waiting access (``top_pwr_entry_race``).

``ard_bnk`` keeps one power timer per rank, loaded with XP at PDE and PDX, SR at SRE and XSR at SRX,
and a power-down flag per rank. A command to a rank whose timer runs or that is down is refused,
except the exit. The look-ahead bits that the picker reads include the power timer, so a read for a
waking rank is picked for the first cycle after XP instead of being dropped and picked again. This
keeps the wake-up cost of an idle page-hit read at XP cycles. With the power states disabled none of
these terms changes the column path, and the idle page-hit read stays at 12 cycles (``top_lat_idle``).

Open points of the microarchitecture
------------------------------------

The README's known-issues list names each open point of the microarchitecture.
