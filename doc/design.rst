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
     - Write-data fetch from the write buffer, masks, the ECC codec, and read routing to the return buffer.
     - Write fetch schedule
   * - ard_seq
     - Initialization from the mode-register table, and quiesce.
     - State only
   * - ard_csr
     - APB4 registers, the three timing sets and the active copy, interrupts and counters.
     - Registers

Read path
---------

A read burst is accepted into its port's AR FIFO. The port splits it into accesses and reserves one
return-buffer line per access, in AR order, from a guaranteed quota of four lines per port and a shared
pool. The access address is decoded in the same cycle by the port's decoder in ``ard_map``, so the insert
arbiter sees decoded fields. The arbiter takes one read and one write per cycle and registers the winner.
``ard_txq`` inserts it, compares its line address with every queued entry and records its dependencies. The
picker chooses among the ready entries whose row is open, and ``ard_bnk`` checks the command against every
timer and places it in a slot. Read data comes back on its exact cycle, is matched to its tag by ``ard_phy``,
passes the decoder in ``ard_dp`` and is written into its return-buffer line. The port's R channel sends
bursts of one ID in AR order.

Write path
----------

A write burst's W beats are accepted once its AW has been taken and a write-buffer line is held. The line
is written under the strobes. When the last beat of an access arrives, the access goes to the arbiter with
its line number and 64-bit byte mask. The queue merges it into the youngest unissued write to the same line
where the ordering rules allow, and otherwise inserts it as a new entry. B is sent when every access of the
burst is in the queue and visible to later reads. When a WR is placed in a slot, ``ard_dp`` reads the line's
beats from the write buffer, applies the masks and presents each beat WDLAT cycles after the command, then
frees the line.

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

Real-time read bound
--------------------

A real-time read counts its deadline from its insert into the read queue. Until then it is ordered like any
other entry. When its age reaches the port's programmed deadline it becomes due. A due read is picked ahead
of everything else. While it waits, no new WR is issued except its blocker, no PRE or ACT is issued to its
bank for another row on behalf of other entries, and a refresh goes ahead of it only at the postponement
limit. The bound for one 64 B real-time read, from the AR handshake to its last R beat, is the sum below.
Each term is the worst case of one event, and the events are taken to follow one another, so the sum is an
upper bound.

.. list-table:: Terms of the bound (cycles, test plan's timing set)
   :header-rows: 1
   :widths: 40 30 10 10 10

   * - Term
     - Formula
     - 575 MHz
     - 400 MHz
     - 200 MHz
   * - Front end, AR handshake to insert
     - split, arbiter, insert
     - 3
     - 3
     - 3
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
   * - **Total, ECC off, one outstanding real-time read**
     -
     - **D + 290**
     - **D + 214**
     - **D + 131**

The precharge-activate term takes the write recovery (WDLAT + B + WR), which exceeds the remaining RAS at
every operating point, then RPPB, a full FAW wait and RCD.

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
     - RAS + RPPB (same bank, other row)
     - 36
     - 25
     - 13
   * - A blocking write to the same line
     - WDLAT + B + WTRL
     - 17
     - 13
     - 10
   * - ECC on: one ECC fill
     - precharge-activate + RDLAT + B + 2
     - 88
     - 66
     - 42
   * - ECC on: a write-back that the fill waits on
     - precharge-activate + WDLAT + B + WTRL
     - 82
     - 60
     - 37

A new write to a line is held at insert while a read of that line waits for a write. A same-line
dependency chain therefore holds at most one write ahead of a real-time read, which the blocking-write term
covers.

The real-time read latency test and the formal deadline property are not yet part of the regression. See the
known issues in the README.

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
SRE reaches the PHY first.

Power states are decided per rank in ``ard_ref``, which already tracks the refresh credit that entry
and exit depend on. Its state (on, power-down, self-refresh) follows the PDE, PDX, SRE and SRX events
of ``ard_bnk``, so a request stays raised until the command is seen and a stale request is refused by
``ard_bnk``. The rank's row sub-controller in ``ard_sch`` issues the commands. An exit is its first
choice and the only one while the rank is down. An entry is its last choice, after refreshes and
idle precharges, and a self-refresh entry becomes a PREA while a bank is open.

``ard_bnk`` keeps one power timer per rank, loaded with XP at PDE and PDX, SR at SRE and XSR at SRX,
and a power-down flag per rank. A command to a rank whose timer runs or that is down is refused,
except the exit. The look-ahead bits that the picker reads include the power timer, so a read for a
waking rank is picked for the first cycle after XP instead of being dropped and picked again. This
keeps the wake-up cost of an idle page-hit read at XP cycles. With the power states disabled none of
these terms changes the column path, and the idle page-hit read stays at 12 cycles (``top_lat_idle``).

Open points of the microarchitecture
------------------------------------

The ECC cache, read-modify-write, the scrubber, the error log and the idle-cause counters are specified
in the architecture but are not yet built. The README's known-issues list names each.
