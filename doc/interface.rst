Ardara-DDRC interface specification
===================================

Ardara-DDRC (top module ``ard_ddrc``) connects eight AXI4 slave ports and an APB4 register port to one
x16 LPDDR5-class channel with one or two ranks, through a command-slot PHY interface. This document
describes everything you can see at those ports and registers. It is written so that you can verify the
block from it without reading the RTL. Where two requests can meet on one address or one resource, it
states the outcome, or states that the order is free.

.. contents::
   :local:
   :depth: 1

Clock and reset
---------------

The block has one clock, ``clk``. At the top operating point it runs at 575 MHz. At the two lower points
the clock generator slows it together with the DRAM clock. The APB4 port is synchronous to ``clk``.

``rst_n`` is active low. It is asserted asynchronously and released inside the block through a two-stage
synchronizer, so the block leaves reset on the second rising edge of ``clk`` after ``rst_n`` rises. There is
only one reset domain. While the internal reset is asserted:

* every AXI ``*ready`` and ``*valid`` output and ``pready`` are low, so no port accepts or offers a
  transfer;
* every ``phy_cmd_*`` output and ``phy_wr_valid`` are zero, and stay zero until the first command after
  reset (``phy_wr_data`` and ``phy_wr_mask`` are data registers without reset and carry no meaning while
  ``phy_wr_valid`` is low);
* all queued and in-flight transactions are discarded and the DRAM content becomes undefined;
* ``phy_init_start`` is low, and software must run initialization again.

After reset the AXI ports accept AR and AW transfers at once, four of each per port, into FIFOs of four.
An accepted request is not split, decoded or given a write-buffer line until the controller runs
(``STATUS.RUNNING`` = 1). An access accepted in the first cycle after reset is therefore decoded under the
configuration that software writes before it starts initialization. Each port also takes up to two W beats
of an accepted AW into its W FIFO. Its further W beats wait until the burst holds a write-buffer line, which
happens only once the controller runs.

The block needs no synchronizer of its own beyond the reset synchronizer, because every port is on
``clk``. It is delivered with ``ard_sync``, the wrapper for a two-flop synchronizer of ``WIDTH`` bits
(``clk``, ``rst_n``, ``async_in``, ``sync_out``), for signals that enter ``clk`` from another domain. While
its ``rst_n`` is low both flops are cleared, so ``sync_out`` is 0. A level on ``async_in`` that is set up
before a rising edge of ``clk`` is on ``sync_out`` after the next rising edge, one to two cycles after it
changes, and one cycle later when the first flop goes metastable.

Top-level ports
---------------

Per-port AXI signals are packed vectors. Port ``p`` occupies bits ``[p*W +: W]`` of a signal whose per-port
width is ``W``. The same packing is used for the two PHY command slots.

.. list-table:: AXI4 slave ports (8 ports)
   :header-rows: 1
   :widths: 22 8 10 60

   * - Signal
     - Dir
     - Width/port
     - Meaning
   * - ``s_awvalid``, ``s_awready``
     - in, out
     - 1
     - Write address handshake
   * - ``s_awid``
     - in
     - 8
     - Write ID
   * - ``s_awaddr``
     - in
     - 33
     - Byte address
   * - ``s_awlen``
     - in
     - 8
     - Beats minus one (up to 256 beats)
   * - ``s_awsize``
     - in
     - 3
     - Bytes per beat, 1 to 16
   * - ``s_awburst``
     - in
     - 2
     - 0 FIXED (answered with an error), 1 INCR, 2 WRAP
   * - ``s_wvalid``, ``s_wready``
     - in, out
     - 1
     - Write data handshake
   * - ``s_wdata``, ``s_wstrb``, ``s_wlast``
     - in
     - 128, 16, 1
     - Write data, byte strobes, last beat
   * - ``s_bvalid``, ``s_bready``
     - out, in
     - 1
     - Write response handshake
   * - ``s_bid``, ``s_bresp``
     - out
     - 8, 2
     - Write response ID and response
   * - ``s_arvalid``, ``s_arready``, ``s_arid``, ``s_araddr``, ``s_arlen``, ``s_arsize``, ``s_arburst``
     - in, out, in...
     - as AW
     - Read address channel
   * - ``s_rvalid``, ``s_rready``
     - out, in
     - 1
     - Read data handshake
   * - ``s_rid``, ``s_rdata``, ``s_rresp``, ``s_rlast``
     - out
     - 8, 128, 2, 1
     - Read ID, data, response, last beat

AxLOCK, AxCACHE, AxPROT, AxQOS and AxREGION are not ports. An exclusive access therefore arrives as a normal
one and is answered OKAY, which tells the master that the exclusive access failed.

.. list-table:: APB4 register port and interrupt
   :header-rows: 1
   :widths: 22 8 10 60

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1
     - APB4 control
   * - ``paddr``
     - in
     - 12
     - Byte address of a 32-bit register; a transfer with bits 1:0 not zero is answered with ``pslverr``
   * - ``pwdata``, ``pstrb``
     - in
     - 32, 4
     - Write data and byte strobes
   * - ``prdata``, ``pready``, ``pslverr``
     - out
     - 32, 1, 1
     - Read data, ready, error
   * - ``irq``
     - out
     - 1
     - Level interrupt from a flop: OR of the enabled bits of ``INT_STATUS`` as they stood in the cycle
       before (section "Fields")

.. list-table:: PHY command-slot interface (2 slots; outputs are registered)
   :header-rows: 1
   :widths: 22 8 10 60

   * - Signal
     - Dir
     - Width/slot
     - Meaning
   * - ``phy_cmd_valid``
     - out
     - 1
     - Slot holds a command
   * - ``phy_cmd_code``
     - out
     - 4
     - Command code (table below)
   * - ``phy_cmd_rank``
     - out
     - 1
     - Rank
   * - ``phy_cmd_bg``
     - out
     - 2
     - Bank group (BG organization only, else 0)
   * - ``phy_cmd_ba``
     - out
     - 4
     - Bank within the group (BG: 2 bits used, 16-bank: 4, 8-bank: 3)
   * - ``phy_cmd_row``
     - out
     - 18
     - Row of an ACT
   * - ``phy_cmd_col``
     - out
     - 6
     - Column of a RD, WR or MWR, in 32-byte units within the 2 KB page
   * - ``phy_cmd_ap``
     - out
     - 1
     - Auto-precharge on RD, WR and MWR
   * - ``phy_cmd_bl32``
     - out
     - 1
     - Burst length of RD, WR and MWR: 1 for BL32 (64 B), 0 for BL16 (32 B)
   * - ``phy_cmd_ma``, ``phy_cmd_op``
     - out
     - 8, 8
     - Mode-register address and MRW data
   * - ``phy_wr_valid``, ``phy_wr_data``, ``phy_wr_mask``
     - out
     - 1, 128, 16
     - Write data beat; a mask bit of 1 means the byte is not written
   * - ``phy_rd_valid``, ``phy_rd_data``
     - in
     - 1, 128
     - Read data beat
   * - ``phy_init_start``, ``phy_init_done``
     - out, in
     - 1
     - Initialization handshake
   * - ``phy_freq_req``, ``phy_freq_set``, ``phy_freq_ack``
     - out, out, in
     - 1, 2, 1
     - Frequency-change handshake and target set

Slot protocol
-------------

.. list-table:: Command codes
   :header-rows: 1

   * - Code
     - Command
     - Code
     - Command
   * - 0
     - (none)
     - 8
     - REFPB, per-bank refresh
   * - 1
     - ACT, activate
     - 9
     - MRW, mode-register write
   * - 2
     - RD, read
     - 10
     - MRR, mode-register read
   * - 3
     - WR, write
     - 11
     - SRE, self-refresh entry
   * - 4
     - MWR, masked write
     - 12
     - SRX, self-refresh exit
   * - 5
     - PRE, precharge one bank
     - 13
     - PDE, power-down entry
   * - 6
     - PREA, precharge all banks
     - 14
     - PDX, power-down exit
   * - 7
     - REFAB, all-bank refresh
     -
     -

A command is issued at cycle T when it is on the ``phy_cmd_*`` outputs during cycle T. Slot 0 is issued
before slot 1 within a cycle, but both count as cycle T for every timing constraint, so two commands share a
cycle only where no constraint between them would be violated. When a column command (RD, WR or MWR) and a
row command share a cycle, the column command is in slot 0.

The bank, row and column fields of PREA, REFAB, SRE, SRX, PDE and PDX carry no meaning.

A write uses MWR when its byte mask does not cover every byte of the burst, and WR otherwise. With burst
length B cycles (4 for BL32, 2 for BL16), write data beat k (k = 0 to B-1) of a WR or MWR issued at T is on
``phy_wr_*`` during cycle T + WDLAT + k. Beat k carries bytes 16k to 16k+15 of the burst.

Read data beat k of a RD issued at T must be on ``phy_rd_*`` during cycle T + RDLAT + k. RDLAT is the total
from the command to the first beat, including the PHY's fixed delay, and is programmed in each timing set.
An MRR issued at T returns one 2-beat burst at T + RDLAT, with the register value in byte 0 of beat 0.

The PHY must deliver every beat of every read on exactly that cycle, in command order. A missing beat, or a
beat on a cycle where none is expected, is a PHY fault. On a PHY fault:

* a read outstanding at the PHY keeps the beats that arrived on their cycle before the fault, which are
  returned OKAY with their data, and every beat due in or after the cycle of the fault is returned with
  SLVERR;
* read data is dropped until no read has been outstanding and no beat has arrived for RDLAT cycles;
* no read is picked for issue while read data is dropped (an RD already chosen in the cycle of the fault
  is on the slot interface at most two cycles after it, and still issues and completes with SLVERR), so the read path recovers within RDLAT cycles of the last
  flushed beat even under full traffic, and the reads and ECC fills that wait are then issued normally;
* ``STATUS.PHY_FAULT`` is set (sticky until reset) and ``INT_STATUS.PHY_FAULT`` is raised.

Reads issued after the read path has recovered complete normally.

Initialization handshake: the controller raises ``phy_init_start`` and holds it until the PHY raises
``phy_init_done``. The PHY must hold ``phy_init_done`` high from then on. It may also keep it high across a
reset of the block, because the controller looks at it only while ``phy_init_start`` is high, so such a
PHY answers the next initialization at once. Initialization always runs the
PHY and the controller at timing set 0. From the cycle in which ``phy_init_start`` rises every timing rule
uses set 0.

Frequency-change handshake: the controller raises ``phy_freq_req`` only during a frequency switch, while
every rank is in self-refresh, no read or write beat is due and no command is issued. ``phy_freq_set``
carries the target set (0 to 2) and stays stable from the start of the switch to its end. The PHY answers
with ``phy_freq_ack`` once it runs at the target operating point and holds it until ``phy_freq_req`` falls.
Every acknowledge that rises while ``phy_freq_req`` is high is taken, and the switch then completes on the
target set. From the cycle in which the acknowledge rises every timing rule uses the target set. The
commands before the switch's SRE have met their rules under the old set by then, so only SR and XSR reach
across the switch.

With ``phy_freq_req`` rising in cycle R and ``FREQ.TIMEOUT`` = N not zero, the time-out ends with cycle
R + N. The request falls three cycles after the acknowledge rises, or in cycle R + N + 1 if that is earlier,
so it falls two cycles after an acknowledge in cycle R + N - 1 and one cycle after an acknowledge in cycle
R + N. If no acknowledge has risen by cycle R + N, the request falls in cycle R + N + 1 and the controller
stays on the old set, and the PHY must then remain at the old operating point. With N = 0 the controller
waits without limit. An acknowledge that arrives after the request has fallen is ignored. ``phy_freq_req``
is low while the block is in reset.

Timing rules
------------

The controller issues commands so that every rule below holds, with cycles counted between the issue cycles
of the two commands and with the parameters of the active timing set. B is the burst length in cycles. In
the BG organization, "same group" means the same bank group. In the 8-bank and 16-bank organizations every
bank counts as being in one group, so the ``_L`` values apply.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - From, to
     - Minimum distance
   * - ACT to RD, WR or MWR, same bank
     - RCD
   * - PRE to ACT, same bank
     - RPPB
   * - PREA to ACT, same rank
     - RPAB
   * - ACT to PRE, same bank
     - RAS
   * - ACT to ACT, same bank
     - RC
   * - ACT to ACT, same rank
     - RRDL (same group), RRDS (other group)
   * - ACT to ACT, same rank, four apart
     - FAW (at most four ACTs in any FAW window)
   * - RD to RD, or WR/MWR to WR/MWR, same rank
     - max(B, CCDL) same group, max(B, CCDS) other group
   * - MWR to MWR, same bank
     - CCDMW
   * - WR or MWR to RD, same rank
     - WDLAT + B + WTRL (same group), WDLAT + B + WTRS (other group)
   * - RD to WR or MWR, any rank
     - RTW
   * - RD to RD, other rank
     - B + RKRD
   * - WR to WR, or WR to RD, other rank
     - B + RKWR
   * - RD to PRE, same bank
     - B + RTP
   * - WR or MWR to PRE, same bank
     - WDLAT + B + WR
   * - Auto-precharge
     - The bank closes at the latest of ACT + RAS and the RD-to-PRE or WR-to-PRE distance above, taken from
       the auto-precharge command and from every earlier RD, WR or MWR to the open row. Its next ACT is at
       least RPPB after that
   * - REFAB
     - Every bank of the rank closed (RPPB after its PRE, RPAB after a PREA); no command to the rank for RFCAB
   * - REFPB
     - Target bank b, and b+8 in the 16-bank and BG organizations, closed; no ACT to them for RFCPB; REFPB to
       REFPB of the same rank at least PBR2PBR; REFPB to ACT of another bank of the rank at least RRDL
   * - MRW to MRW; MRW to any other command
     - MRW; MRD
   * - SRE
     - Every bank of the rank closed (RPPB after its PRE, RPAB after a PREA), and the rank not in power-down
   * - PDE
     - The rank not in power-down or self-refresh; open banks are allowed
   * - SRE to SRX; SRX to any command; PDE to PDX; PDX to any command
     - SR; XSR; XP; XP
   * - Any command to a rank in self-refresh or power-down
     - Only SRX, or PDX, is issued

RTW keeps the read and write data windows apart on the device side. Read data reaches the PHY boundary
after the PHY's own delay, so a write beat on ``phy_wr_*`` can share a cycle with a read beat of an earlier RD
on ``phy_rd_*``.

Refresh count
~~~~~~~~~~~~~

Each rank keeps a refresh count in intervals of length I, which is REFI in all-bank mode and REFIPB in
per-bank mode (``CFG.REF_PER_BANK``). The owed count of a rank is the number of its intervals that have ended
minus the refreshes issued to it since the count started. A REFAB counts one in all-bank mode and a REFPB
counts one in per-bank mode. The owed count never exceeds L and never falls below -L, where L is ``REF.LIMIT``
(a value above 8 acts as 8). With L = 0 every refresh is issued after its interval ends, so the owed count
reaches 1 until it is issued. A refresh is therefore postponed or pulled in by at most L intervals. The device
needs only the average rate, because every row must be refreshed within its retention time and the refreshes
are spread over that time (the DDR packet-buffer thesis, section 2.2.1, "SDRAM"). LPDDR5 allows up to eight
refreshes to be postponed and up to eight to be pulled in, so any L up to 8 is safe.

The count starts at one of the points below. Rank 0's k-th interval ends k x I cycles after that point.
Rank 1 is staggered by half an interval, so its k-th interval ends floor(I / 2) + (k - 1) x I cycles after it.

.. list-table:: Start of the refresh count
   :header-rows: 1
   :widths: 35 65

   * - Event
     - Start point
   * - End of initialization
     - The first cycle after reset in which ``STATUS.RUNNING`` is 1. The initialization sequence, including
       the mode-register table, carries no refresh, and no data is written before this cycle.
   * - SRX of a rank that entered self-refresh on idle
     - The cycle in which that SRX is on the slot interface, for that rank only, with no stagger
   * - SRX after a frequency switch, or after its time-out
     - The cycle before the SRX of the last rank is on the slot interface, for every rank, with rank 1
       staggered again

Nothing else restarts the count. It keeps running in power-down, during a quiesce and through a later
initialization without reset, because none of them refreshes the device. Where such an initialization
changes the active set, the interval in progress ends with the length that it started with, and the next
interval takes the length of the new set. The interval in progress is the one that has not ended by the
cycle in which ``phy_init_start`` rises. From a rank's SRE to its SRX the
count is suspended. A rank enters self-refresh owing at most one refresh, the interval that can end between
the entry decision and the SRE. Refreshes pulled in before the entry are not carried over, and no refresh is
forced on exit.

In an initialization after the first, the controller finishes every queued access and every owed refresh,
with every rank awake, and then stops issuing commands. ``phy_init_start`` rises in the next cycle, and from
that cycle on every command keeps the timing rules of set 0, counted from the earlier commands too. For
this, no command is issued in the G cycles after the rise, where G is the longest distance of the table in
section "Timing rules" with the values of set 0 and B = 4. For the auto-precharge row that distance is
max(RAS, WDLAT + B + WR, B + RTP) + RPPB. At the test plan's set 0, G is XSR (166 cycles). After the G
cycles refresh goes on during the rest of the PHY handshake and between the commands of the mode-register
table. A refresh that is owed when a command of the table is due is issued before that command. No refresh
is placed within an entry's gap, which lasts the largest of WAIT, MRW and MRD after the entry's command and,
for an MRR, at least until its data has returned. No refresh interval ends in the cycle in which
``phy_init_start`` rises or in the three cycles before it, unless ``REF.EN`` is written to 1 in those cycles, so at
most the interval in progress ends within the G cycles, however short it is. The owed count therefore stays
within L through the initialization as long as I of set 0 is longer than RPAB + 32 cycles plus the largest
of G and every entry's gap.

In per-bank mode each REFPB covers one bank pair, banks b and b + 8 in the 16-bank and BG organizations and
bank b alone with 8 banks. The pairs are refreshed in the fixed rotation 0, 1, ..., 7, which carries on
across restarts of the count. A pair is therefore due once per rotation of 8 x REFIPB cycles. For each pair,
the rotations that have ended since the start (with the same stagger as its rank) minus the pair's REFPB
commands stay between -2 and 1. This window follows from the owed count and the rotation, and you can check
it at the slot interface on its own.

You must program REFIPB no larger than REFI / 8, rounded down. A rotation then never takes longer than REFI,
so every bank is refreshed at least as often as LPDDR5 requires. It may be refreshed slightly more often,
because both intervals are rounded down to whole cycles. In the test plan's set at 200 MHz, for example, a
rotation takes 776 cycles against a REFI of 780. Refreshes beyond the requirement do no harm, so the
window's lower end only reflects the pull-in limit.

Power states and frequency switch
---------------------------------

Power-down and self-refresh on idle
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each rank counts the cycles in which no access for it is queued. Refreshes and power commands do not
restart the count. With ``PWR.PD_IDLE`` not zero, a rank whose count reaches PD_IDLE and that owes no
refresh enters power-down (PDE) once its bank timers and the data bus are idle. Open rows stay open.
While power-down is enabled, an idle rank pulls in no refresh except ahead of a self-refresh entry, so it
reaches power-down PD_IDLE cycles after its last access rather than after a run of pulled-in refreshes. The
rank leaves power-down (PDX) when an access for it is queued, when a refresh becomes owed, when its count
reaches SR_IDLE, or when the controller stops admitting accesses. Refreshes owed in power-down are
issued after the exit, and the rank enters power-down again as soon as it owes none and its timers
have expired, because its idle count was not restarted.

With ``PWR.SR_IDLE`` not zero, a rank whose count reaches SR_IDLE and that owes no refresh enters
self-refresh. Refreshes that can be pulled in and a PREA that closes the open banks are issued first, in
either order, and the PREA may be issued twice. SRE follows the precharge time of the last PREA. The rank leaves self-refresh (SRX), no earlier than SR cycles after SRE, when
an access for it is queued or when the controller stops admitting accesses. The device refreshes itself
in self-refresh, so refresh accounting restarts at SRX as stated under the timing rules.

With two ranks each rank enters and leaves its power states on its own. A value of zero disables the
state. An SR_IDLE at or below PD_IDLE sends an idle rank straight to self-refresh.

.. list-table:: Wake-up cost of a read (first R beat, beyond RDLAT)
   :header-rows: 1

   * - State of the rank
     - Idle page-hit 64 B read
     - Bound at set 0 (575 MHz)
   * - Power states disabled
     - at most 12 cycles
     - 12
   * - Power-down
     - at most 12 + XP cycles for a read queued before the PDE is issued, else 12 + 2 x XP, because the
       exit waits XP after the PDE
     - 17 or 22
   * - Self-refresh
     - at most 12 + XSR + RCD cycles for a read queued before the SRE is issued, because the row was closed
       for SRE, else 12 + SR + XSR + RCD, because the exit waits SR after the SRE
     - 189 or 198

Frequency switch
~~~~~~~~~~~~~~~~

You start a switch by writing ``CTRL`` with FREQ_START = 1 and FREQ_TARGET set to the target set, while
``STATUS.RUNNING`` is 1. The switch runs these steps, and ``STATUS.FREQ_BUSY`` is 1 throughout:

#. ``STATUS.RUNNING`` falls. New AR and AW transfers wait in the port FIFOs, unsplit, and W beats wait
   in the port's W FIFO (``s_wready`` falls when it is full). A burst already being split stops at the
   next access and resumes after the switch. Responses of queued accesses are returned as usual.
#. Every queued access completes with its data. Scheduling goes on under the normal rules, so a due
   real-time read keeps its deadline, and a refresh at the postponement limit goes ahead of every other
   row command of its rank, including those of a due real-time read. Each rank in a power state is woken.
#. When both queues are empty, no data is in flight, no rank owes a refresh and every rank is awake,
   refresh is held and the controller takes the command slots. Owed refreshes are therefore zero at
   self-refresh entry, apart from an interval that ends during the next steps.
#. Once every bank timer has expired, each rank gets a PREA and, RPAB later, an SRE.
#. The PHY handshake runs with the target set.
#. On the acknowledge the active copy is loaded from the target set and ``STATUS.ACTIVE_SET`` changes.
   After SR cycles of the new set each rank gets an SRX, and refresh restarts with zero credit and fresh
   intervals (rank 1 half an interval later).
#. After XSR cycles of the new set, ``STATUS.RUNNING`` rises, ``STATUS.FREQ_BUSY`` falls, admission
   resumes and ``INT_STATUS.FREQ_DONE`` is set. If ``CTRL.QUIESCE`` is 1 at that point, the controller
   goes to the quiesced state instead of running.

Nothing queued is lost or duplicated, and no access is accepted into the queues during the switch.

.. list-table:: Frequency switch errors
   :header-rows: 1

   * - Case
     - Response
     - State afterwards
   * - FREQ_START while a switch runs, while the controller is not running (before initialization, during
       initialization or a quiesce), or in a write that also sets INIT_START or QUIESCE
     - Request ignored, ``STATUS.FREQ_ERR`` set, ``STATUS.FREQ_CAUSE`` = 1, ``INT_STATUS.FREQ_ERR`` set
     - Unchanged: a running switch goes on, and its own completion is reported as usual
   * - FREQ_TARGET = 3, in a case that the row above does not cover (it takes precedence, so cause 1 is
       reported)
     - Request ignored, ``STATUS.FREQ_ERR`` set, ``STATUS.FREQ_CAUSE`` = 2, ``INT_STATUS.FREQ_ERR`` set
     - Unchanged: the controller keeps running on its active set
   * - No ``phy_freq_ack`` by the end of the time-out (when TIMEOUT is not zero)
     - ``phy_freq_req`` falls, ``STATUS.FREQ_ERR`` set, ``STATUS.FREQ_CAUSE`` = 3,
       ``INT_STATUS.FREQ_ERR`` set, no FREQ_DONE
     - The active set is unchanged. The ranks leave self-refresh, refresh restarts as after a switch and
       the controller runs again on the old set.

``STATUS.FREQ_ERR`` stays set until reset or ``CTRL.INIT_START``. ``CTRL.INIT_START`` written during a
switch is ignored, so you write it after FREQ_BUSY has fallen. A reset in the middle of a switch acts as
every reset does: the switch is abandoned, queued accesses are discarded, and initialization then runs at
set 0.

Address map
-----------

Every port access is decoded into rank, bank, row and column before it is queued.
The decode takes the byte address ``A``, the bank organization, the rank count, the map, the burst size and the row width ``R`` (14 to 18 bits), all from the static configuration.
A page is 2 KB, so the byte offset within a page always takes 11 bits.
The column counts 32-byte units within the page (``col[5:0]``), and with 64 B bursts ``col[0]`` is always 0.

The bank is given as a flat index from 0 to 15.
With 8 banks only ``bank[2:0]`` is used and ``bank[3]`` is 0.
With 4 bank groups the bank group is ``bank[1:0]`` (BG in the tables) and the bank within the group is ``bank[3:2]`` (BA).

Capacity
~~~~~~~~

One rank holds 2^(11 + banks bits + R) bytes, and two ranks hold twice that.

=========  ==========  ==========  ==========  ==========  ==========
Banks      R = 14      R = 15      R = 16      R = 17      R = 18
=========  ==========  ==========  ==========  ==========  ==========
8          256 MB      512 MB      1 GB        2 GB        4 GB
16 or BG   512 MB      1 GB        2 GB        4 GB        8 GB
=========  ==========  ==========  ==========  ==========  ==========

The port address is 33 bits wide.
With two ranks of 8 GB the rank bit is ``A[33]``, which a port cannot reach, so port traffic then sees rank 0 only.

The first address beyond the data (``map_data_limit``) is the capacity, or 7/8 of the capacity when ECC is enabled.
A capacity of 16 GB does not fit the 34-bit limit, so the limit then reads as all ones, which admits every port address.
The limit is registered and follows a configuration change one cycle later.

ECC region
~~~~~~~~~~

With ECC enabled the top eighth of the capacity holds the check bytes.
The region starts at ``ECC_BASE`` = 7/8 of the capacity, taken from the configuration rather than from a register.
The check byte of the 64-bit word at data address ``A`` is at ``ECC_BASE + A/8``, so the 64 B ECC line at ``ECC_BASE/64 + A/512`` covers 512 bytes of data.
With 32 B bursts the ECC access is 32 B at ``ECC_BASE/32 + A/256`` and covers 256 bytes of data.
Because data addresses stay below ``ECC_BASE``, ``A/8`` stays below 1/8 of the capacity and the sum is formed without a carry.
ECC line addresses go through the same map as data.

ECC cache
~~~~~~~~~

Check bytes are cached in 16 lines. A line is one access of the ECC region: 64 B with BL32, covering
512 B of data, or 32 B with BL16, covering 256 B. A data access uses 8 (BL32) or 4 (BL16) consecutive check
bytes of one line, starting at byte ``8 x A[8:6]`` (BL32) or ``4 x A[7:5]`` (BL16) of the line, where ``A``
is the access address. Check byte ``w`` of an access belongs to the 64-bit word at ``A + 8w``.

Every check byte has a valid and a dirty bit. You will see the cache at the DRAM as follows.

* A read with ECC on needs its check bytes valid before its RD is issued. If they are not, one fill is
  issued for the line: a read of the whole ECC access, which writes only the check bytes still invalid.
  Reads that share a line share its fill.
* A write with ECC on needs no fill. The check bytes of the words that it writes are computed when its
  data is sent and become valid and dirty. Words that it does not touch keep their state.
* A read takes its check bytes from the cache when its RD issues, so a later write to the same words
  cannot change the bytes that decode it.
* When a line must be reused and is dirty, it is written back with one masked write of the ECC access
  that carries exactly its dirty check bytes. The dirty bits are cleared when the bytes are copied. The
  line stays in the cache, and is hit, until that write is issued. It is then freed only if no queued
  access uses it and no check byte has become dirty again. Otherwise it stays cached.
* A line in use by a queued access (pinned) is never reused. A read pins its line from its insert, or from
  when a line becomes free, until its RD issues. A write pins its line from its grant until its check
  bytes are written. A write is granted when nothing but its line holds it, except a sub-word write,
  which is granted as soon as its RMW fill waits for no older write. Its fill looks up its line only
  after that grant, so the fill always finds the line cached and the line stays cached from the fill's
  RD to the merged write.
* A line is taken while a best-effort, low-latency or internal read or any write pins it, while any of
  its check bytes is dirty, or while its write-back is outstanding. At most 12 lines are taken, except
  for the lines of writes that inherit a real-time read's priority (next item). A general lookup (every
  lookup except a real-time read, an RMW fill whose parent write holds its line, and a write that
  inherits a late read's priority) that would take one more line (a miss that allocates, or a hit on a
  line that is not taken) is refused while 12 lines are taken, and is retried. If a taken line is then
  idle and dirty, its write-back is started, so that a line is freed when that write-back's WR issues.
  The line may still count as taken in the cycle after the WR. The lines that are not taken are clean
  and pinned, if at all, only by real-time reads, so a real-time read finds its line cached or a clean
  line that is idle or pinned by another real-time read. A read or an RMW fill that inherits a real-time
  read's priority looks up its line as a real-time read, and its pin counts as a real-time pin, so it
  does not make the line taken.
* A write that inherits a late real-time read's priority looks up its line as real-time. It is granted a
  hit, or an idle invalid or clean line, even while 12 lines are taken, and the line it takes counts as
  taken, so the count may pass 12 by one line for each such write. The late read is looked up after that
  write's WR and hits the same line, so it needs none of the four clean lines, which remain for the other
  real-time reads. While more than 12 lines are taken and no write-back is outstanding, the write-back of
  an idle dirty line is started in a lookup slot that no request uses, so the count returns to 12 one
  write-back after the late read has read.
* A write-back never starts on a line whose write-back is outstanding, so at most one write-back of an
  ECC line is queued at a time.
* Setting CTRL.ECC_FLUSH writes back every dirty line and drops every clean line, each once it is not
  pinned. ECC_CTRL.FLUSH_BUSY stays 1 until no line is dirty, no write-back is outstanding and every line
  still cached is pinned. Quiesce the controller first if you need the cache empty.
* While CFG.ECC_EN is 0 the cache is empty, no lookup is asked, and no lookup is marked or waiting.
  Flush it before you clear ECC_EN, or the write is refused. ECC_EN is set only before initialization,
  and it is cleared only while no access is queued or in flight (section "Registers").

Accesses to one ECC line follow the same-address rules of the queues. A fill is never answered from a
queued write-back, and it waits for the write-back's WR. ECC fills use up to 16 read entries, one for each
line, and write-backs one write entry, which no other traffic may take. Their data never passes through
the write buffer: a write-back is sent from one of two write-back buffers in ``ard_ecc``. Write-backs are queued as
low-latency writes, or as real-time writes when a real-time read's miss started them.

Waiting for a line
^^^^^^^^^^^^^^^^^^

General lookups are asked in rotation over the read entries and over the write entries, reads and
writes in turn. A general lookup that is refused is marked. While no lookup waits, marked lookups are
asked again in rotation, before any lookup that was never refused, and the first of them that is refused
again becomes the waiting lookup. While a lookup waits, it is asked at every turn of
its kind, and lookups that were never refused are asked in the other turns. After the waiting lookup
has been refused 4 times, no other general lookup is asked until it is granted. Real-time reads, RMW
fills whose parent holds its line and inheriting writes are asked throughout.

At most eight writes hold a grant or have a lookup in flight at once. Inheriting writes are asked past
this cap, and they count toward it. While a write waits, other general writes are asked only while the
waiting write has a lookup in flight, so unless inheriting writes fill the cap, it has room for the
waiting write whenever that write is answered.
A marked write counts as marked only while the cap has room. A write that the cap keeps from being asked
therefore does not hold back lookups that were never refused, among them the older reads that the writes
holding the cap wait for.

The cache counts refused lookups from one write-back WR to the next. A refused real-time lookup sets
the count to its maximum. While the count is at least ECC_CTRL.DRAIN_AFTER and a write-back is
outstanding, the scheduler takes both write watermarks as 0, so it enters write mode as soon as a
write can issue and stays in it while one can, and a write-back (low-latency, or real-time for a
real-time lookup) goes ahead of the best-effort writes. It does the same while a write that a write held at insert waits for (rule 5 of
"Same-address outcomes") is ready to issue, that is, it waits for no older read of its line and, with ECC
on, holds its ECC line. That write is picked as an aged write. A held write therefore waits for the older
reads of that write's line, for its ECC line and RMW merge, and then for one write turnaround and the
aged writes ahead of it, and never for the write queue to reach its high watermark. Those reads and the
RMW fill get read mode through aging (section "Aging and outstanding reads") while the drain keeps write
mode. Every due entry (a due real-time read, a due ECC fill or a due RMW fill) still ends write mode at
once, unless a write that a due read waits for or a real-time write-back can issue.

The worst wait of a read with ECC on, from its AR handshake to its first R beat, is given below. It
holds for a burst whose first access is its port's only outstanding read access, with RREADY high,
all-bank refresh (per-bank refresh: REFIPB and RFCPB in place of REFI and RFCAB) and no real-time read
late or due during the wait. All values are in cycles of the active timing set. B is the burst in cycles (4 with
BL32), PA the precharge-activate term (WDLAT + B + WR) + RPPB + FAW + RCD, Q, B0, E, AT and the refresh
count R(T) of a wait of T cycles as in section "Aging and outstanding reads", and
N = max(1, ECC_CTRL.DRAIN_AFTER).

.. list-table:: Worst wait with ECC on
   :header-rows: 1
   :widths: 15 45 40

   * - Term
     - Meaning
     - Formula
   * - Q
     - Read once it has its check bytes, from its insert (aging)
     - As in section "Aging and outstanding reads"
   * - T_wb
     - ECC write-back, from its start to its WR
     - Least T_wb >= 11 + 6 x N + 10 x (max(PA, 64) + AT - 64 + 4) + R(T_wb) x RFCAB + RTW + 2 x max(B, CCDL)
   * - F
     - ECC fill of a line, from its request to its last beat
     - 12 + Q + T_wb
   * - H
     - Waiting lookup, until it is granted
     - 6 x 4 + F + Q + 2 x T_wb
   * - W_q
     - Best-effort or low-latency read, from its insert to its first beat
     - Q + F + 128 x H
   * - W_BE, W_LL
     - Best-effort or low-latency read, AR handshake to first beat
     - AGE + 2 x W_q + 16

For a burst that is not its port's only outstanding read access, add floor(m / 4) x W_q and 4 x m for
the m older read accesses of the port outstanding at its AR handshake, and one cycle for every cycle in
which RREADY is low during the wait. The insert wait of W_BE and W_LL, AGE + W_q + 16, also takes RMW
fills and scrub reads to use at most 20 of the read entries freed within W_q, which leaves 16 takes for
port reads. With the reset values and the test plan's 575 MHz set (one rank, AGE 256, REF.LIMIT 8,
DRAIN_AFTER 4) Q is 10,501, T_wb 4,031, F 14,544, H 33,131, W_q 4,265,813 and W_BE and W_LL 8,531,898
cycles. With two ranks Q (19,685) is past the saturation of the wait count, so no figure is given.

The figures are loose by construction: 128 x H takes every lookup ahead of the read to wait its own
worst case, one after another. The design document derives them and gives the measured waits.

Bit tables
~~~~~~~~~~

In the tables ``R`` is the programmed row width, and ``A[14+R:15]`` means the ``R`` bits from bit 15 up.
With one rank the rank is 0 and no address bit above the row is decoded.
Bits above the capacity are ignored.

In the continuous map the column sits directly above the burst offset, followed by bank, row and rank.
In the bank-interleaved map the bank sits directly above the burst offset, so consecutive accesses rotate over all banks and, with bank groups, alternate groups.
With 32 B bursts in that map, ``col[0]`` comes from the bit above the bank.
The XOR map places the fields as the interleaved map does and then XORs the bank with the low row bits and the rank with the next row bit (``^`` in the tables).

Continuous map, 64 B bursts (BL32)
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

================  ==============================  ==============================  ==============================
Field             8 banks                         16 banks                        4 bank groups
================  ==============================  ==============================  ==============================
Byte in burst     A[5:0]                          A[5:0]                          A[5:0]
Column            col[5:1] = A[10:6], col[0] = 0  col[5:1] = A[10:6], col[0] = 0  col[5:1] = A[10:6], col[0] = 0
Bank              A[13:11]                        A[14:11]                        BG = A[12:11], BA = A[14:13]
Row               A[13+R:14]                      A[14+R:15]                      A[14+R:15]
Rank (two ranks)  A[14+R]                         A[15+R]                         A[15+R]
================  ==============================  ==============================  ==============================

Continuous map, 32 B bursts (BL16)
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

================  ==================  ==================  ============================
Field             8 banks             16 banks            4 bank groups
================  ==================  ==================  ============================
Byte in burst     A[4:0]              A[4:0]              A[4:0]
Column            col[5:0] = A[10:5]  col[5:0] = A[10:5]  col[5:0] = A[10:5]
Bank              A[13:11]            A[14:11]            BG = A[12:11], BA = A[14:13]
Row               A[13+R:14]          A[14+R:15]          A[14+R:15]
Rank (two ranks)  A[14+R]             A[15+R]             A[15+R]
================  ==================  ==================  ============================

Bank-interleaved map, 64 B bursts (BL32)
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

================  ==============================  ===============================  ===============================
Field             8 banks                         16 banks                         4 bank groups
================  ==============================  ===============================  ===============================
Byte in burst     A[5:0]                          A[5:0]                           A[5:0]
Column            col[5:1] = A[13:9], col[0] = 0  col[5:1] = A[14:10], col[0] = 0  col[5:1] = A[14:10], col[0] = 0
Bank              A[8:6]                          A[9:6]                           BG = A[7:6], BA = A[9:8]
Row               A[13+R:14]                      A[14+R:15]                       A[14+R:15]
Rank (two ranks)  A[14+R]                         A[15+R]                          A[15+R]
================  ==============================  ===============================  ===============================

Bank-interleaved map, 32 B bursts (BL16)
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

================  ==================  ==================  ========================
Field             8 banks             16 banks            4 bank groups
================  ==================  ==================  ========================
Byte in burst     A[4:0]              A[4:0]              A[4:0]
Column            col[5:0] = A[13:8]  col[5:0] = A[14:9]  col[5:0] = A[14:9]
Bank              A[7:5]              A[8:5]              BG = A[6:5], BA = A[8:7]
Row               A[13+R:14]          A[14+R:15]          A[14+R:15]
Rank (two ranks)  A[14+R]             A[15+R]             A[15+R]
================  ==================  ==================  ========================

XOR map, 64 B bursts (BL32)
^^^^^^^^^^^^^^^^^^^^^^^^^^^

================  ==============================  ===============================  ==============================================
Field             8 banks                         16 banks                         4 bank groups
================  ==============================  ===============================  ==============================================
Byte in burst     A[5:0]                          A[5:0]                           A[5:0]
Column            col[5:1] = A[13:9], col[0] = 0  col[5:1] = A[14:10], col[0] = 0  col[5:1] = A[14:10], col[0] = 0
Bank              A[8:6] ^ row[2:0]               A[9:6] ^ row[3:0]                BG = A[7:6] ^ row[1:0], BA = A[9:8] ^ row[3:2]
Row               A[13+R:14]                      A[14+R:15]                       A[14+R:15]
Rank (two ranks)  A[14+R] ^ row[3]                A[15+R] ^ row[4]                 A[15+R] ^ row[4]
================  ==============================  ===============================  ==============================================

XOR map, 32 B bursts (BL16)
^^^^^^^^^^^^^^^^^^^^^^^^^^^

================  ==================  ==================  ==============================================
Field             8 banks             16 banks            4 bank groups
================  ==================  ==================  ==============================================
Byte in burst     A[4:0]              A[4:0]              A[4:0]
Column            col[5:0] = A[13:8]  col[5:0] = A[14:9]  col[5:0] = A[14:9]
Bank              A[7:5] ^ row[2:0]   A[8:5] ^ row[3:0]   BG = A[6:5] ^ row[1:0], BA = A[8:7] ^ row[3:2]
Row               A[13+R:14]          A[14+R:15]          A[14+R:15]
Rank (two ranks)  A[14+R] ^ row[3]    A[15+R] ^ row[4]    A[15+R] ^ row[4]
================  ==================  ==================  ==============================================

Requests and responses
----------------------

An access is one DRAM burst of 32 B (BL16) or 64 B (BL32), chosen at initialization by ``CFG.BL32``. Every AXI
burst is split in address order into burst-aligned accesses. A WRAP burst is split in the order of its beats.
A WRAP burst whose beats wrap inside one access is split into two accesses of that address, one for the
beats before the wrap and one for the beats after it, and an access of another port can come between them.
A narrow or unaligned burst can put several beats into one access, and its write strobes become the access's
byte mask.

.. list-table:: Error responses
   :header-rows: 1

   * - Case
     - Response
     - What happens
   * - FIXED burst (read or write), and bursts that break AXI rules: a reserved burst type, AxSIZE above
       16 bytes, a WRAP burst with a length other than 2, 4, 8 or 16 or with a start not aligned to AxSIZE,
       and an INCR burst that crosses a 4 KB boundary
     - SLVERR on every R beat, or on B
     - Never reaches the queues. W data is accepted and dropped. R data is zero.
   * - Any byte of the burst at or above the data limit (capacity, or the start of the ECC region with ECC on)
     - DECERR on every R beat, or on B
     - As for FIXED
   * - Read of a word marked poisoned
     - SLVERR on the beats that carry the word
     - Data is returned as read
   * - PHY fault
     - SLVERR on every beat of a read outstanding at the PHY that is due in or after the cycle of the fault
     - See the slot protocol

A burst that breaks an AXI rule and also reaches the data limit gets SLVERR.

Reads of one port and one ID complete in AR order, whichever rank, bank or queue serves their accesses, and
each R burst is delivered whole, never interleaved with another burst. Bursts with different IDs on one port
complete in the order their data is ready, by the rule below.

Each port keeps up to four accepted read bursts in its burst table and four more in its AR FIFO, which passes
the oldest on when a slot of the table is free. A slot is freed when its burst's last beat enters the port's
R output stage, which holds four beats, so up to four more bursts can wait there for ``s_rready``.
``s_arready`` is low only while the AR FIFO is full. A running port therefore takes at least eight AR
transfers before ``s_arready`` falls, and at most 12 of its accepted bursts are without their RLAST. The
rules below apply to the bursts of the table. A burst may start its R
transfer when every older burst of its ID on the port has finished, and when either it has been split in
full (every access has its return-buffer line) or it is the oldest unfinished burst of the port. Among the
bursts that may start, the oldest one whose first beat is in the return buffer starts first. When none has
its first beat, the port waits on the oldest one that may start, and changes to another burst as soon as
that burst's first beat arrives, provided the burst waited on has not sent a beat. Once a burst has sent a
beat it keeps the R channel until its last beat, so a later beat whose data is late stalls the channel.
An error burst (SLVERR or DECERR without a DRAM access) counts as having its first beat.

You can therefore rely on three outcomes. Same-ID bursts complete in AR order. A burst of another ID whose
data has arrived is not held behind an older burst whose first beat has not, unless that older burst has
started or the younger one is still being split. No burst waits forever, because the oldest unfinished
burst can always start. Writes of one port complete (B) in AW order. The order between reads and writes of
one port is free, as AXI allows. A write is visible to every later read from any port once its B response
has been sent.

Rate regulation
---------------

Each port with a non-zero ``QOS_TOKEN.RATE`` is held back by a token bucket. The bucket gains RATE/256
tokens every cycle and holds at most D = max(DEPTH, 2) tokens, and every read or write access that the port
hands to the queues takes one token. The port is offered to the insert arbiter in a cycle only when its
bucket, after that cycle's refill, holds at least two tokens, because a read and a write of the port can be
taken in the same cycle. The bucket therefore never holds fewer than zero tokens, and DEPTH values of 0 and
1 act as 2. The bucket starts empty at reset and fills at once when RATE is 0.

The regulator keeps to the following tolerance, counting read and write accesses of the port together over
any window of T cycles:

* at most D + RATE·T/256 accesses are taken;
* when DEPTH is at least 3 and RATE at most 128, a port that always has an access waiting and is never
  refused by the arbiter or by a full queue is given at least RATE·T/256 - D accesses.

With D = 2 the bucket is full while it waits to be offered, and the refill of that cycle is lost, so such a
port can fall short of its rate by up to one RATE/256 per two accesses.

Real-time deadlines
-------------------

A read of a port whose ``QOS_CFG.CLASS`` is real-time becomes late when its age in the read queue reaches
``QOS_DEADLINE``. A late read is due, and is picked ahead of every other entry. With ECC on it is due
only once it has its check bytes, so that it cannot hold its bank against the fill that it waits for.

While a late read waits for older writes to its line, those writes and their older writes to the same
line inherit its priority, and no other write does. The reads of that line which an inheriting write waits
for, because they are older than it, inherit the priority one cycle later. With ECC on an inheriting
sub-word write also passes the priority on to its RMW fill. An inheriting read or RMW fill looks up its
line as a real-time read, so it may take one of the four cache lines kept for real-time reads and its pin
does not count as a taken line. The ECC fill of its line inherits the deadline, and the read itself is due
once its check bytes are valid (with ECC off, at once). The write counts as due once it has its ECC line
and its merge. A due read or an inheriting write keeps its row against other entries only from the first
cycle in which it can issue (it is ready, which for the write also means that the older reads and writes of
its line have issued) until it issues. An entry that waits for another entry keeps no row, so whatever it
waits for can take its bank.

An ECC write-back started for a real-time lookup is a real-time write. It counts as due only while it can
issue, that is, while it is ready and no refresh holds or occupies its bank. A refresh holds a bank that it
needs once it has reached its postponement limit, and occupies a bank from the REFAB or REFPB that covers
it until the bank's row timers allow an ACT again. While the write-back counts as due, it is picked as a
write that a due read waits for, so due reads do not hold it back. The other writes are then barred,
except those that due reads wait for, and the aged turns are off (section "Aging and outstanding reads").
While a refresh holds or occupies its bank, the write-back bars nothing, so the other writes can issue
during the refresh.
The design document derives the bound that these rules give, in its section "Real-time read bound".

``QOS_CFG.CLASS`` and ``QOS_DEADLINE`` are read in every cycle for every queued read of the port, so a
change applies at once to the reads already queued. A read of a port moved away from real-time stops being
late, and a queued read of a port moved to real-time is late as soon as its age reaches the deadline.

Aging and outstanding reads
---------------------------

A queue entry whose age reaches ``AGE`` is aged and is picked ahead of every entry that is neither due nor
aged, oldest first among the aged. An aged miss may close a row that holds ready hits, unless the row was
opened for one of those hits and that hit is aged. A row is opened for an entry by the entry's own ACT,
and it is kept for that entry only until its column command issues or the row is closed. While a bank
holds an aged miss that can issue and no aged hit that its row was opened for, only due entries and the
entry that the row was opened for take column commands on that bank, so a stream of hits cannot keep the
bank's precharge timer from running out.

Aged entries also move the scheduler between reads and writes. An entry counts here when it is aged,
ready and hits its open row, and the column hold of a due or aged miss of its bank does not hold it. Such a read ends write mode once write mode has lasted 64 cycles, and such a
write enters write mode once read mode has lasted 64 cycles. While such an entry of the current direction
waits, the direction is kept until it has lasted 64 cycles, against the write watermarks, the write
drains and a read that waits for a write. A turn that began because the direction left had no ready entry
on an open row counts as 64 cycles long at once. A direction with no ready entry on an open row is still
left at once, and a due entry still ends write mode at once unless a write that a due read waits for or a
real-time write-back can issue. A change of direction takes effect after
the column commands already chosen. These rules are off while an entry is due, while a real-time ECC
write-back counts as due (section "Real-time deadlines"), while a write holds a late read's priority, and
while a real-time read is late and a write drain (section "Waiting for a line") is raised.

Requests also age at the two insert arbiters. Each arbiter counts, for every port, the cycles in which the
port presents a request to it while the controller runs (a read access, or a write access while the port
has no write in its hold register), whether or not the port is offered in that cycle. The count starts
again from 0 when the port's request is taken, and a port whose count has reached ``AGE`` is aged at the
insert. While an aged port is offered, the takes of the arbiter alternate between aged turns and class
turns. An aged turn goes to the offered aged ports in round-robin order, and a class turn goes by class
as it does without aging: real-time, then low-latency, then best-effort, in round-robin order within the
class. A read take that only the real-time reserve allows is always a class turn. Returns from the hold
registers and internal requests go ahead of both, as before.

A best-effort or low-latency read therefore completes within S = AGE + 2 x Q + 16 cycles, from the AR
handshake of its burst to its last R beat, whatever the load of the other ports, except in the case
given at the end of this section. This holds for a burst
whose first access is its port's only outstanding read access, with ``s_rready`` high and neither the
port's regulator nor MAX_RD holding it. The access ages at the insert within AGE cycles. Every entry queued
at that point leaves within Q, and the access is then taken within 16 takes, because at most seven other
aged ports are ahead of it and a class turn comes between two aged turns. Q, the wait from the insert to
the last beat, is the least value with Q >= AGE + 64 x E + B0 + (R - 1) x RFC.

B0 is the real-time bound at deadline 0 with ECC off of the design document (section "Real-time read
bound", one or two ranks). Once the read has aged, a row of its bank is kept against it only for an aged
entry that the row was opened for, and the column hold described above keeps a stream of other
hits from delaying its PRE. Hits queued after the read therefore never keep the row, and every row cycle
of the bank before the read's own ACT serves an entry that the row pick puts ahead of it. At most 63
older entries can be ahead of the read, and each of them and the read itself costs at most
E = max(RC, 64) + AT - 64 + 4 cycles: a row cycle of its bank or a turn of the other direction, then the
column commands already chosen, both turnarounds and the pick.
AT = 64 + 2 x max(B, CCDL) + (WDLAT + B + WTRL) + RTW is one turn with those commands and turnarounds,
and B is the burst in cycles (4 with BL32). With two ranks E also holds RANK_GROUP x max(B, CCDL) + B +
RKRD for the rank group that the entry may wait for. R = N x (L + max(L, 1) + ceil(Q / I)) is the number
of refreshes that can fall in a wait of Q cycles, where N is the number of ranks, L is ``REF.LIMIT`` (a
value above 8 acts as 8), and I and RFC are REFI and RFCAB, or REFIPB and RFCPB in per-bank mode. Each
rank's intervals that end during the wait give at most ceil(Q / I) of them, and because the owed count
stays between -L and max(L, 1) (section "Refresh count") at most L + max(L, 1) more can be issued. B0
already holds one. Cycles in which the rules above are off are added to Q.

With the test plan's 575 MHz set and the reset values (AGE 256, REF.LIMIT 8, RANK_GROUP 16), one rank
gives E 105, B0 285, R 21, Q 10,501 and S 21,274 cycles. Two ranks give E 175, B0 291, R 50 and Q 19,685,
which is past the limit of the next paragraph, so S is not given for two ranks at the reset values. With
ECC on the read first waits for its check bytes, and section "Waiting for a line" gives the whole wait.

With ECC off a port write is taken at the write insert within AGE + Q_w + 16 cycles of its last W beat,
and its B follows once it is in the queue. Q_w is the least value with Q_w >= AGE + 32 x E + B0 +
(R - 1) x RFC, with R taken over Q_w, because at most 31 older writes can be ahead of an aged write. With
the reset values Q_w is 6,979 cycles with one rank and 13,113 with two. A write held at insert (rule 5 of
section "Same-address outcomes") also waits until the write it waits for has issued, within Q_w because
that write counts as aged, and then for its return to the insert, within Q_w more.

The order among the aged is taken from the age field of the pick keys. An aged entry's field holds 128
plus its wait past ``AGE`` in steps of 128 cycles, and an entry that is not aged holds its wait saturated
at 127, so every aged entry is picked ahead of every entry that is neither due nor aged, and aged entries
are ordered by age to within 128 cycles. Entries in the same 128-cycle step are ordered by entry index. A
read allocated less than 128 cycles after an aged read can therefore go first, and with ``AGE`` of 127 or
more every such read is already queued when the aged read ages, so the count of 63 entries ahead holds.
The wait count saturates at 16,383 cycles, where entries are equal again and ordered by entry index, so
the bounds above hold where Q and Q_w are at most 16,383 cycles.

The row pick ranks the preferred direction above the age field, and a low-latency entry ranks with the
aged ones. While the row picks prefer writes (in write mode or at the high watermark), every aged or
low-latency write miss of a bank therefore gets its ACT ahead of an aged read miss of that bank, and
while they prefer reads every such read miss goes ahead of an aged write miss. A write stream that keeps
the write queue at its high watermark can hold an aged read miss without a bound, so S and the write
bound above do not cover that case.

``QOS_CFG.MAX_RD`` counts the read accesses of a port from their insert into the read queue until their
last beat is written into the return buffer. While the count equals MAX_RD the port is not offered to the
read insert arbiter. Reads answered from a queued write count until their forward copy ends.

ECC errors
~~~~~~~~~~

With ECC on, every 64-bit word read from the DRAM is checked against its check byte before it goes
anywhere. The check bytes of a read are taken from the ECC cache when its RD issues. A single-bit error,
in the data or in the check byte, is corrected. A word with any other nonzero syndrome is uncorrectable.
Port reads, RMW fills and scrub reads are decoded. ECC fills (reads of the ECC region) are not, so an
error in a check byte shows up in the data words that it covers.

.. list-table:: ECC error outcomes
   :header-rows: 1
   :widths: 30 25 45

   * - Case
     - Response
     - What happens
   * - Single-bit error in a word of a port read
     - OKAY
     - Corrected data is returned. The error is logged and ERR_CE_COUNT counts it. The DRAM copy is
       left as it is until the scrubber or a write replaces it.
   * - Uncorrectable word in a port read (double-bit error or poisoned word)
     - SLVERR on each R beat that carries the word
     - The word is returned as read. The other beats of the burst are OKAY. The error is logged and
       ERR_UE_COUNT counts it. It is never written back.
   * - Bad check byte in the ECC cache (for example a double-bit error in the check byte in the DRAM
       before its fill)
     - SLVERR on the beats of every read whose word uses that check byte
     - Reads of other words of the same ECC line are OKAY. Each read counts once per word.
   * - Read forwarded from a queued write whose word is poisoned
     - SLVERR on the beats that carry the word
     - The word is not logged, because no decode takes place.
   * - Write that covers part of a 64-bit word
     - OKAY on B, also when its fill is uncorrectable
     - Read-modify-write, see below.
   * - Port access to the ECC region
     - DECERR, as for any address beyond the data limit
     - The access never reaches the queues.

A write whose strobes cover only part of a 64-bit word needs the other bytes of the word to form its check
byte. With read-modify-write, the write entry is locked, an internal read of its line (the RMW fill) is
decoded, and the bytes that the write does not cover are merged into its buffer line before the write is
issued. The B response of the write is sent when it is inserted, as for every write, so it is OKAY even when
the fill turns out to be uncorrectable. Each word of such a fill that the write does not cover completely
is then written with its computed check byte XORed with 0x7F (the poison pattern). Its syndrome is 0x7F,
which is uncorrectable, so every later read of the word returns SLVERR until a write that covers the whole
word replaces it. The fill's error is logged with source RMW. Every sub-word write has a fill of its own,
and each fill decodes its whole access (32 B or 64 B), so an uncorrectable word is counted once by every
fill of its access, including the fills of writes that do not touch the word. A single-bit error in a fill is corrected before the
merge, so the word is written back with good data and a valid check byte.

The poison pattern has seven bits set, and every column of the check matrix has one, three or five. A
poisoned word therefore never decodes as correctable, and one flipped bit anywhere in it (data or check
byte) gives a syndrome with an even number of bits set, which is also uncorrectable. Such a read returns
SLVERR and leaves the word as read. A double-bit error also has an even syndrome, so syndrome 0x7F in the
log means a poisoned word or an error of three or more bits, and a poisoned word with one flipped bit is
logged like a double-bit error.

Error log
~~~~~~~~~

The log keeps the first error seen after ERR_INFO.VALID was last cleared: the word address (ERR_ADDR), the
syndrome, the type, the source and the port. Any later error sets ERR_INFO.OVERFLOW and leaves the logged
one in place. When both words of one beat fail in the same cycle, the lower word is logged and OVERFLOW is
set. ERR_CE_COUNT and ERR_UE_COUNT count every failing word, whether or not the log takes it, and each one
sets INT_STATUS.ECC_CE or ECC_UE. Beats that arrive with a PHY fault are not logged or counted.

Scrubber and memory initialization
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The scrubber walks the accesses from SCRUB_START to SCRUB_END (64 B each with BL32, 32 B with BL16) and
wraps back to the start. It starts from SCRUB_START each time SCRUB_EN goes from 0 to 1. It keeps one scrub
read in flight, as best-effort traffic, and starts the next one no sooner than SCRUB_RATE cycles after the
last. If the read has corrected words, those words (and no uncorrectable ones) are written back with a
masked write. When every word of the access was corrected, the last word is left to the next pass, so the
write-back is always a masked write. If any write to the line is inserted after the scrub read and before
the write-back's data is sent, the write-back writes nothing (it is dropped at its insert or goes out with
every byte masked), because the newer write carries newer data and its own check bytes. Uncorrectable
words are logged and left as they are.
Nothing is issued while STATUS.RUNNING is 0.

ECC_CTRL.INIT_START writes zero data to every access of the same range, and its check bytes (zero) through
the ECC cache, so that a read of a line that was never written gets no error. Run it once after
initialization, with ECC on, before the first port access. INIT_BUSY stays 1 until the last write is queued,
even while that write is held at insert, and no port access is admitted in that time.

Same-address outcomes
---------------------

The request queues (``ard_txq``) keep the accesses to one line in insert order. A write is inserted when its line is in the write queue and visible to the read CAM, and its B response follows, so it is globally visible from then on. The order of accesses to one line at the DRAM equals their insert order, and a read returns, for every byte, the value of the last write inserted before it. Port traffic and internal traffic (ECC fills and write-backs, RMW fills, scrub reads and writes) follow the same rules. Two Murphi models check these rules, and ``make model`` runs them.

Rules
~~~~~

#. A read never passes an older write to its line. If the youngest older write is a port write, unissued, unlocked, has no poisoned word and covers every byte that the read returns, a port read is answered from that write's buffer line. Otherwise the read waits until that write's WR has issued. A read of a poisoned word therefore always reads the DRAM copy, which carries the poison check byte, and gets SLVERR on that beat.
#. A write is not issued while an older read of its line is still to issue.
#. A write merges only into the youngest unissued write to its line, and only while that entry is unlocked, unpicked and without a waiting read. Otherwise it becomes a new entry, even when an older entry of the line could take it. A merge copies the new bytes into the older line and ORs the masks. A write that covers every byte of the older entry is not copied. The entry adopts the new line and the old line is freed.
#. An entry is locked from the merge decision until the last copied beat is written, while it is picked, while a forward copies from it and while its RMW fill is outstanding. A buffer line is freed only when no forward or copy reads it.
#. A new write is held at insert while any read of its line waits for a write. With ECC on, a write that does not merge is also held while an unissued write to its line is queued, unless it is an ECC write-back. A port write is also held, even where it could merge, while an earlier held write of its line still waits. A held write does not hold the read insert, so reads of every port enter ahead of it. A held port write holds only the later writes of its own port, which enter after it in their order, and a held scrub or initialization write holds only the later scrub and initialization writes. A held write is checked again at insert once the youngest write of its line at the time of the hold has issued and no earlier held write of its line still waits. Held writes are checked again oldest first and ahead of every new port write, a held scrub or initialization write first of all, and one that is held again keeps its place in that order. A held write that waits only for an earlier held write of its line does not hold back new port writes. A port hands its write accesses to the insert in AW order, whatever their IDs. The port writes of one line are therefore inserted in the order in which they first reached the insert, those of one port in AW order, and they reach the DRAM in that order, and no port write that reaches the insert after a held port write is inserted ahead of it on its line. Internal writes are not held behind held writes. ECC write-backs never share a line with a port write and initialization admits no port access, so only a scrub write-back can enter ahead of a held port write, and it needs a scrub read of the line first. While the write that a held write waits for can issue, it counts as aged and the write watermarks are taken as 0 (section "Waiting for a line"). With ECC on a read therefore waits for at most one write. The models find no ordering fault without these holds.
#. An RMW fill is ordered as if inserted just before its parent write. It waits for every older WR, never forwards, and reads the DRAM. A sub-word write is inserted together with its fill, in the same cycle, so it is held until a read entry is free for the fill. A sub-word write that is held for its line (rule 5) does not hold the read insert. With ECC on a sub-word write never merges. It always becomes a new entry with its own fill, so every unlocked write entry covers whole words and no merge leaves a word partly written.
#. With ECC on, 16 read entries are kept for ECC fills, one for each cache line, and four for real-time port reads. A read holds its entry from its grant to its column issue, or to the end of its forward. The fill reserve lacks 16 entries less those that ECC fills hold, and the real-time reserve 4 less those that real-time port reads hold, each never less than 0. An ECC fill is admitted while a read entry is free, and only while more are free than the real-time reserve lacks once ECC fills hold 16. A real-time port read is admitted only while more read entries are free than the fill reserve lacks, and once real-time port reads hold four entries it is admitted as any other port read, leaving the entry of a waiting sub-word write too. Any other read (another port read, an RMW fill, a scrub read) is admitted only while more are free than the two reserves lack together. A sub-word port write needs one free read entry beyond that for its fill, and while a sub-word write waited at a port in the previous cycle, other port reads also leave that entry. A scrub read that is short of entries lets real-time port reads pass it. An ECC fill therefore never waits for a read entry, and nor does a real-time port read while fewer than four real-time port reads hold entries. With ECC off only the real-time reserve is kept, and a port read that it does not cover is admitted while more read entries are free than the reserve lacks. One write entry serves only ECC write-backs, scrub and init writes need more than 1 free write entry, and a port write more than 2. ECC write-back data sits in ``ard_ecc``, so a write-back takes no write-buffer line. An ECC fill or write-back never waits behind a port, RMW or scrub access that is held at insert, so those accesses cannot block the check bytes they wait for.

With ECC on, every check byte (one per 64-bit word) has a valid and a dirty bit. A fill writes only the check bytes that are still invalid. A line is evicted only while it is unpinned and has no fill outstanding. Its write-back copies the dirty check bytes and clears their dirty bits at once, and the line stays resident and hittable until the write-back's WR issues. The line is then freed only if it is unpinned and no check byte has become dirty again. A poisoned word is written with the computed check byte XORed with a constant whose syndrome is uncorrectable. A word is poisoned when its RMW fill is uncorrectable and the parent does not write the whole word, and a later merge that covers the word clears the poison. A scrub write-back is dropped if any write to the line (new entry or merge) was inserted after the scrub read. Scrub write-backs are never merge targets or forward sources.

Pipeline
~~~~~~~~

An access spends one cycle in the insert stage, where its line is compared with every entry, and the next cycle in the commit stage. A read entry is written at insert and can be picked at once. The commit stage selects the youngest match and decides merge, forward or new entry. It also receives the winner of pick stage two. Pick stage one sets the picked mask, and the entry stays masked until ard_bnk confirms or drops its command. WR data is read from the buffer line when the pick commits. The pipeline model showed that the commit stage needs the following.

======================  ==============================================================
Case                    Rule
======================  ==============================================================
Same-cycle insert       A read and a write of one line that enter insert in the same
                        cycle are ordered read first. The write's commit sees the read,
                        so the write is held, and it never merges into an entry that
                        the read forwards from or waits on.
New-entry bypass        The commit also matches entries allocated after its compare,
                        that is, by the previous commit or the same-cycle read insert.
Confirm bypass          An entry whose RD or WR is confirmed in the commit cycle counts
                        as issued. No read waits on it and no write records it as an
                        older read.
Lock re-check           A pick is cancelled at commit if its entry is locked, or if it
                        is a read that must wait or forward.
======================  ==============================================================

The RTL of ``ard_txq`` takes the insert compare, the youngest-match selection and the merge or forward
decision in one cycle, and writes the entry at the end of it. It therefore has no gap between compare and
commit for the new-entry bypass to close. The confirm bypass and the lock re-check are met by the picker and
the bank unit: an entry in the pick pipeline is never chosen as a merge target or forward source, and the bank
unit refuses a write whose entry is locked when its command would be placed in a slot.

Results
~~~~~~~

Both models keep a shadow of the globally visible value of every byte, updated at each B response. A read fails if a byte is outside its legal set under AXI ordering (the shadow when it arrived, or a later write) or differs from the last write inserted before it. The last write to every byte must always be in the DRAM or in a queued entry, and an idle model must hold it in the DRAM with matching check bytes. A message that the receiving state does not expect is an error. The message model fails on any state in which no rule is enabled, and the pipeline model on any state with pending work in which nothing can move.

The models run with rumur (2025.02.02) on two threads, and a run fails after five minutes. The five runs in the table must pass. Every other run reverses one decision and passes only if the verifier reports the expected fault. Logs and traces are written to ``$(MODEL_DIR)``.

==========================  =============================================  ==========  =======
Run                         Configuration                                  States      Seconds
==========================  =============================================  ==========  =======
order_msg_ecc               ECC on, 3 writes, 2 reads, 1 eviction          1,367,913   67
order_msg_scrub             ECC on, 2 writes, 1 read, scrub, 1 SBE, 1 DBE  1,894,801   97
order_msg_plain             ECC off, 4 writes, 2 reads, 4 buffer lines     697,608     39
txq_pipe_writes             4 writes, 1 read                               642,718     45
txq_pipe_reads              3 writes, 2 reads                              695,810     54
==========================  =============================================  ==========  =======

All runs of ``make model`` take about 10 minutes, compilation included. Two further checks were run by hand. With the hold of rule 5 removed, neither model finds a fault (``order_msg_ecc`` and ``txq_pipe_reads`` sizes). A cover run of the pipeline model shows that no released line ever waits for a reader, because the lock keeps forwards and copies off every line that can be released. The rule is kept for the RTL all the same.

What the models leave out
~~~~~~~~~~~~~~~~~~~~~~~~~

The message model treats each step (insert, merge decision, copy end, pick, WR or RD issue, fill data) as one atomic message on one line of three bytes in two words. The state does not depend on the port that sent a request, so the ports are not told apart and every interleaving of their requests is covered. It leaves out QoS classes, deadlines and the real-time reserve, per-ID return order, the ECC cache's capacity (one ECC line, with eviction as a free event) and the scheduler's priorities (any eligible write is picked, then issued or dropped). Port reads complete at RD issue and forwards complete at once. Faults flip data words only, one of each kind. A single-bit error in a poisoned word is taken as uncorrectable, which the poison pattern guarantees for every bit position (section "ECC errors").

The pipeline model has no ECC, RMW or internal traffic. It uses one line of two bytes, so a copy takes two beats, and a stall input holds every copy for a cycle. It has two read entries, three write entries and four buffer lines, one command in flight to ard_bnk (confirmed, dropped or held each cycle) and one column command per cycle. Pick stage one may choose any eligible entry or none.

Counterexamples
~~~~~~~~~~~~~~~

Each case below is what a model reports when the decision is reversed. Each becomes a directed test.

``txq_merge_youngest`` (both models). W1 is picked. W2 arrives and becomes a new entry. W3 merges into W2 and its copy is still running when ard_bnk drops W1. W4 arrives and, if it may merge into any older unlocked entry, merges into W1. W1 issues before W2, so the DRAM ends with W2's bytes after W4's B, and a read inserted after W4 forwards W2's byte from the youngest entry.

``txq_insert_back_to_back``. Three writes to byte 0 enter on consecutive cycles. Without the new-entry bypass, W2 misses W1's new entry and becomes a second entry, and W3 sees W1 but not W2 and merges into W1. W1 issues first, so W3's byte is overwritten by W2's. A read that enters insert in the cycle in which a write commits misses it in the same way and reads the DRAM ahead of the WR.

``txq_confirm_same_cycle``. R1 is picked. W1 to the same line enters while R1's RD is at ard_bnk, and the RD is confirmed in the cycle in which W1 commits. Without the confirm bypass, W1 records R1 as an older read and that bit is never cleared. W1 never issues, and R2 waits behind W1 forever.

``txq_pick_merge_race``. W1 (byte 0) is an entry. W2 (byte 1) merges into W1 in the cycle in which pick stage one picks W1. Without the re-check, the WR takes byte 1 from W1's line before the copy writes it.

``ecc_rmw_fill_order``. With ECC on, a byte write becomes an entry while an older write to the line is picked. If its fill is queued after it, the fill waits for the parent as an older write and the parent waits for its fill. Nothing issues again.

``ecc_reserve_rmw``. With ECC on and the ECC line uncached, two byte writes to one line follow each other. If RMW fills may use the ECC reserve, the first fill takes the internal entry and the second the reserved one, and the ECC fill that both need can never be inserted.

``ecc_writeback_redirty``. W1 issues and the ECC line is evicted. The write-back copies W1's check bytes. W2 issues while the write-back waits and writes its check bytes into the resident line. If the dirty bits are cleared at the write-back's WR, or the line is freed there regardless, W2's check bytes are lost and the next read decodes W2's data with W1's check bytes.

``ecc_scrub_write_race``. A scrub read is queued behind W1. W2 is inserted, the scrub read finds a single-bit error and writes the corrected line back. If the write-back ignores W2, it is ordered after W2 and restores W1's data.

Registers
---------

The register block is an APB4 slave on the controller clock. Every register is 32 bits wide and
word aligned. PREADY is low while the block is in reset and high from the first clock edge after
it, so every transfer completes in two cycles without wait states. Read data is taken in the setup
phase and returned in the access phase. A write takes effect at the end of its access phase and
honours PSTRB byte by byte. The status that a W1P command starts or clears shows from the second cycle
after its access phase: STATUS.FREQ_BUSY, ECC_CTRL.FLUSH_BUSY and INIT_BUSY, STATUS.FREQ_ERR cleared by
CTRL.INIT_START, and the counters cleared by CNT_CTRL.CLEAR. A read in the transfer that directly follows
the write therefore still returns the old value (FREQ_BUSY 0 with RUNNING 1, for example), and every later
transfer returns the new one. ECC_CTRL.CNT_CLEAR clears ERR_CE_COUNT and ERR_UE_COUNT at the end of its
access phase, so they read 0 from the next transfer.

PSLVERR is asserted in the access phase in the cases below, and the transfer then changes nothing. No
field of a refused write is taken. Every case is decided from the state in the setup cycle.

* The address is not listed below, or PADDR[1:0] is not zero.
* The transfer writes CFG or ECC_BASE while the controller is not stopped.
* The transfer writes CFG or ECC_BASE with a change that is allowed only before initialization (below),
  and a CTRL write has set INIT_START since reset.
* The transfer writes CFG and clears ECC_EN, and the data path was not idle in the setup cycle or in any
  of the 8 cycles before it.

A write changes a field when an implemented bit of the field lies in a byte that PSTRB enables and its
written value differs from the register. A write that changes nothing is accepted whenever the controller
is stopped. A change of ECC_BASE, of any CFG field but ECC_EN, or of ECC_EN from 0 to 1 is allowed only
before initialization. To change one of them later you reset the block and bring it up again. Clearing
ECC_EN is also allowed in a quiesce.

The controller is stopped while STATUS.RUNNING, INIT_BUSY and FREQ_BUSY are 0, except in the cycle after
a CTRL write that sets INIT_START, and only while CTRL.QUIESCE is 1 once INIT_START has been written since
reset. You can therefore write CFG and ECC_BASE before the first initialization and in a quiesce, never
during an initialization or a frequency switch, and never in the cycle after the CTRL write that clears
QUIESCE, in which RUNNING is still 0.

The data path is idle in a cycle when both queues are empty (STATUS.RQ_EMPTY and WQ_EMPTY are 1), no port
or internal access waits in the insert register of ``ard_qos``, no ECC fill, write-back, scrub or
initialization request is offered, no command waits in the scheduler or the bank unit, no data of an
issued command is due at the slot interface, no ECC cache flush is requested or running
(ECC_CTRL.FLUSH_BUSY), no memory initialization runs (ECC_CTRL.INIT_BUSY), and no ECC cache line is dirty
or has a write-back pending. Every command counts, refreshes and power-state commands included, so in a
quiesce a write that clears ECC_EN is refused if its setup cycle comes within 8 cycles after such a command
has been placed. At the slot interface a write that clears ECC_EN is refused while an access is queued,
until the last data beat of the last column command has passed, and for at least 8 cycles after that. To
clear ECC_EN, quiesce the controller, flush the ECC cache, wait until STATUS.QUIESCED, RQ_EMPTY and
WQ_EMPTY are 1 and ECC_CTRL.FLUSH_BUSY is 0, and write CFG. Write it again if PSLVERR is asserted.

A write to a read-only register or bit is ignored without an error. Reserved bits and write-only
bits read as 0.

Access types: RO read-only, RW read-write, RWS read-write with the PSLVERR rules above, W1C write 1 to
clear, W1P write 1 to pulse for one cycle (reads 0), Z reads 0 and ignores writes.

Register map
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 18 12 8 52

   * - Offset
     - Register
     - Reset
     - Access
     - Meaning
   * - 0x000
     - ID
     - 0x41524444
     - RO
     - Block identifier
   * - 0x004
     - VERSION
     - 0x00010000
     - RO
     - Register map version
   * - 0x008
     - CTRL
     - 0x00000000
     - mixed
     - Sequence control, fields below
   * - 0x00C
     - STATUS
     - see fields
     - RO
     - Controller state, fields below
   * - 0x010
     - CFG
     - 0x00001052
     - RWS
     - Static configuration, fields below
   * - 0x014
     - ECC_BASE
     - 0x01C00000
     - RWS
     - Bits 26:0 are stored and read back but have no effect, because the ECC region always starts at 7/8 of
       the capacity (section "ECC region")
   * - 0x018
     - PAGE
     - 0x00400000
     - RW
     - Page policy, fields below
   * - 0x01C
     - SCHED
     - 0x00100818
     - RW
     - Scheduler settings, fields below
   * - 0x020
     - REF
     - 0x00000108
     - RW
     - Refresh settings, fields below
   * - 0x024
     - PWR
     - 0x00000000
     - RW
     - Power-state idle times, fields below
   * - 0x028
     - AGE
     - 0x00000100
     - RW
     - Bits 11:0 give the queue age, in cycles, at which an entry counts as aged
   * - 0x02C
     - SEQ
     - 0x00000000
     - RW
     - Bits 5:0 give the number of MRW table entries that initialization issues (0 to 32)
   * - 0x030
     - INT_STATUS
     - 0x00000000
     - W1C
     - Interrupt status, one bit per source, fields below
   * - 0x034
     - INT_ENABLE
     - 0x00000000
     - RW
     - Interrupt enable, same bit positions as INT_STATUS
   * - 0x038
     - MRR_DATA
     - 0x00000000
     - RO
     - Last mode-register read, fields below
   * - 0x03C
     - FREQ
     - 0x00001000
     - RW
     - Bits 15:0 give the cycles that a frequency switch waits for ``phy_freq_ack``, 0 waits without limit
   * - 0x100 + 0x10 p
     - QOS_CFG p
     - 0x00000000
     - RW
     - Class and read limit of port p (0 to 7), fields below
   * - 0x104 + 0x10 p
     - QOS_DEADLINE p
     - 0x00000100
     - RW
     - Bits 11:0 give the deadline, in cycles, of a real-time read of port p
   * - 0x108 + 0x10 p
     - QOS_TOKEN p
     - 0x00100000
     - RW
     - Token bucket of port p, fields below
   * - 0x200 + 0x80 s + 4 f
     - TSET s, field f
     - see timing sets
     - RW
     - Bits 15:0 hold timing field f (0 to 31) of set s (0 to 2), in cycles
   * - 0x400 + 4 i
     - MRW i
     - 0x00000000
     - RW
     - Entry i (0 to 31) of the mode-register table, fields below
   * - 0x500
     - ECC_CTRL
     - 0x00000400
     - mixed
     - Scrubber, memory initialization and counter control, fields below
   * - 0x504
     - SCRUB_START
     - 0x00000000
     - RW
     - Bits 26:0 hold the first line (byte address bits 32:6) that the scrubber and initialization cover
   * - 0x508
     - SCRUB_END
     - 0x00000000
     - RW
     - Bits 26:0 hold the line after the last one covered. 0 means the data limit.
   * - 0x50C
     - SCRUB_RATE
     - 0x00001000
     - RW
     - Bits 23:0 give the cycles from one scrub read to the next
   * - 0x510
     - ERR_ADDR
     - 0x00000000
     - RO
     - Bits 29:0 hold bits 32:3 of the byte address of the logged 64-bit word
   * - 0x514
     - ERR_INFO
     - 0x00000000
     - mixed
     - Logged error, fields below
   * - 0x518
     - ERR_CE_COUNT
     - 0x00000000
     - RO
     - Corrected words, saturating at 0xFFFFFFFF
   * - 0x51C
     - ERR_UE_COUNT
     - 0x00000000
     - RO
     - Uncorrectable and poisoned words, saturating at 0xFFFFFFFF
   * - 0x600
     - CNT_CTRL
     - 0x00000000
     - mixed
     - Counter control, fields below
   * - 0x604
     - CNT_TOTAL_LO
     - 0x00000000
     - RO
     - Cycles counted, bits 31:0
   * - 0x608
     - CNT_TOTAL_HI
     - 0x00000000
     - RO
     - Cycles counted, bits 63:32, as captured by the last read of CNT_TOTAL_LO
   * - 0x60C
     - CNT_RD_DATA
     - 0x00000000
     - RO
     - Data-bus cycles busy with read data
   * - 0x610
     - CNT_WR_DATA
     - 0x00000000
     - RO
     - Data-bus cycles busy with write data
   * - 0x614
     - CNT_IDLE_REF
     - 0x00000000
     - RO
     - Idle cycles attributed to refresh
   * - 0x618
     - CNT_IDLE_TURN
     - 0x00000000
     - RO
     - Idle cycles attributed to turnaround
   * - 0x61C
     - CNT_IDLE_BANK
     - 0x00000000
     - RO
     - Idle cycles attributed to bank conflict
   * - 0x620
     - CNT_IDLE_CMD
     - 0x00000000
     - RO
     - Idle cycles attributed to the command bus
   * - 0x624
     - CNT_IDLE_NOREQ
     - 0x00000000
     - RO
     - Idle cycles with no request
   * - 0x628
     - CNT_WASTE_WR_32
     - 0x00000000
     - RO
     - Masked write bytes with 32 B bursts
   * - 0x62C
     - CNT_WASTE_RD_32
     - 0x00000000
     - RO
     - Read bytes that reach no port, with 32 B bursts
   * - 0x630
     - CNT_WASTE_WR_64
     - 0x00000000
     - RO
     - Masked write bytes with 64 B bursts
   * - 0x634
     - CNT_WASTE_RD_64
     - 0x00000000
     - RO
     - Read bytes that reach no port, with 64 B bursts
   * - 0x638
     - CNT_READS
     - 0x00000000
     - RO
     - RD commands
   * - 0x63C
     - CNT_WRITES
     - 0x00000000
     - RO
     - WR and MWR commands
   * - 0x640 + 4 p
     - CNT_RT_LAT p
     - 0x00000000
     - RO
     - Bits 15:0 give the largest read latency of port p while it is real-time
   * - 0x660
     - CNT_ACTS
     - 0x00000000
     - RO
     - ACT commands
   * - 0x664
     - CNT_REFS
     - 0x00000000
     - RO
     - REFAB and REFPB commands
   * - 0x668
     - CNT_ECC_CE
     - 0x00000000
     - RO
     - Corrected 64-bit words
   * - 0x66C
     - CNT_ECC_UE
     - 0x00000000
     - RO
     - Uncorrectable 64-bit words
   * - 0x680 + 4 p
     - CNT_RT_LATE p
     - 0x00000000
     - RO
     - Reads of port p, while it is real-time, whose latency exceeded CNT_RT_BOUND p
   * - 0x6A0 + 4 p
     - CNT_RT_BOUND p
     - 0x0000FFFF
     - RW
     - Bits 15:0 give the latency bound of port p, in cycles

Fields
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 10 10 10 54

   * - Register
     - Bits
     - Field
     - Access
     - Meaning
   * - CTRL
     - 0
     - INIT_START
     - W1P
     - Starts initialization. Also clears STATUS.PHY_FAULT and MRR_DATA.VALID.
   * - CTRL
     - 1
     - QUIESCE
     - RW
     - While 1, the controller stops admitting accesses and drains
   * - CTRL
     - 2
     - FREQ_START
     - W1P
     - Starts a frequency switch to FREQ_TARGET
   * - CTRL
     - 5:4
     - FREQ_TARGET
     - RW
     - Timing set of the next frequency switch
   * - CTRL
     - 8
     - ECC_FLUSH
     - W1P
     - Writes every dirty line of the ECC cache back and invalidates the clean idle lines.
       ECC_CTRL.FLUSH_BUSY shows its progress.
   * - STATUS
     - 0
     - RUNNING
     - RO
     - The controller admits and schedules accesses
   * - STATUS
     - 1
     - INIT_BUSY
     - RO
     - Initialization is in progress
   * - STATUS
     - 2
     - QUIESCED
     - RO
     - The quiesce requested by CTRL.QUIESCE is complete
   * - STATUS
     - 3
     - FREQ_BUSY
     - RO
     - A frequency switch is in progress
   * - STATUS
     - 5:4
     - ACTIVE_SET
     - RO
     - Timing set last loaded into the active copy (0 after reset)
   * - STATUS
     - 8
     - PHY_FAULT
     - RO
     - Sticky, set by a PHY fault, cleared by reset and by CTRL.INIT_START
   * - STATUS
     - 9
     - FREQ_ERR
     - RO
     - Sticky, set by a refused or timed-out frequency switch, cleared by reset and by CTRL.INIT_START
   * - STATUS
     - 11:10
     - FREQ_CAUSE
     - RO
     - Cause of the last frequency-switch error: 1 not accepted in this state, 2 invalid set, 3 PHY
       time-out (0 after reset)
   * - STATUS
     - 16
     - RQ_EMPTY
     - RO
     - The read queue is empty
   * - STATUS
     - 17
     - WQ_EMPTY
     - RO
     - The write queue is empty
   * - CFG
     - 1:0
     - BANK_ORG
     - RWS
     - 0 eight banks, 1 sixteen banks, 2 four bank groups (reset 2)
   * - CFG
     - 2
     - TWO_RANKS
     - RWS
     - 1 for two ranks (reset 0)
   * - CFG
     - 5:4
     - MAP
     - RWS
     - 0 continuous, 1 bank-interleaved, 2 XOR-hashed (reset 1)
   * - CFG
     - 6
     - BL32
     - RWS
     - 1 for 64-byte bursts, 0 for 32-byte bursts (reset 1)
   * - CFG
     - 7
     - ECC_EN
     - RWS
     - 1 enables inline ECC (reset 0). Set only before initialization, cleared only with the data path
       idle and no ECC line dirty.
   * - CFG
     - 12:8
     - ROW_BITS
     - RWS
     - Row address width, 14 to 18 (reset 16)
   * - CFG
     - 16
     - REF_PER_BANK
     - RWS
     - 1 for per-bank refresh (reset 0)
   * - PAGE
     - 1:0
     - POLICY
     - RW
     - 0 open, 1 closed, 2 idle timer (reset 0)
   * - PAGE
     - 31:16
     - TIMER
     - RW
     - Idle cycles before a bank is precharged under the idle-timer policy (reset 64)
   * - SCHED
     - 5:0
     - WR_HI
     - RW
     - Write-queue level that enters write mode (reset 24)
   * - SCHED
     - 13:8
     - WR_LO
     - RW
     - Write-queue level that leaves write mode (reset 8)
   * - SCHED
     - 23:16
     - RANK_GROUP
     - RW
     - Column commands kept on one rank before a switch (reset 16)
   * - REF
     - 3:0
     - LIMIT
     - RW
     - Refresh postponement and pull-in limit, at most 8 (reset 8)
   * - REF
     - 8
     - EN
     - RW
     - 1 enables refresh (reset 1)
   * - PWR
     - 15:0
     - PD_IDLE
     - RW
     - Idle cycles before power-down entry, 0 disables (reset 0)
   * - PWR
     - 31:16
     - SR_IDLE
     - RW
     - Idle cycles before self-refresh entry, 0 disables (reset 0)
   * - INT_STATUS, INT_ENABLE
     - 0
     - PHY_FAULT
     - W1C, RW
     - Set by each PHY fault
   * - INT_STATUS, INT_ENABLE
     - 1, 2
     - ECC_CE, ECC_UE
     - W1C, RW
     - Set by every corrected (ECC_CE) or uncorrectable (ECC_UE) word, whether or not the log takes it
   * - INT_STATUS, INT_ENABLE
     - 3
     - INIT_DONE
     - W1C, RW
     - Set when initialization completes
   * - INT_STATUS, INT_ENABLE
     - 4
     - FREQ_DONE
     - W1C, RW
     - Set when a frequency switch completes on its target set
   * - INT_STATUS, INT_ENABLE
     - 5
     - FREQ_ERR
     - W1C, RW
     - Set by each frequency-switch error
   * - MRR_DATA
     - 7:0
     - DATA
     - RO
     - Value returned by the last MRR entry of the table. An entry for both ranks issues an MRR to each, and
       the value of rank 1 is kept
   * - MRR_DATA
     - 8
     - VALID
     - RO
     - DATA holds a value, cleared by CTRL.INIT_START
   * - QOS_CFG
     - 1:0
     - CLASS
     - RW
     - 0 best-effort, 1 low-latency, 2 real-time (reset 0)
   * - QOS_CFG
     - 15:8
     - MAX_RD
     - RW
     - Outstanding read accesses allowed, 0 means no limit (reset 0)
   * - QOS_TOKEN
     - 15:0
     - RATE
     - RW
     - Tokens added per cycle in units of 1/256, 0 leaves the port unregulated (reset 0)
   * - QOS_TOKEN
     - 23:16
     - DEPTH
     - RW
     - Bucket depth in tokens (reset 16)
   * - MRW i
     - 1:0
     - RANK
     - RW
     - Rank mask, bit r selects rank r
   * - MRW i
     - 2
     - IS_MRR
     - RW
     - 1 issues an MRR instead of an MRW
   * - MRW i
     - 15:8
     - MA
     - RW
     - Mode-register address
   * - MRW i
     - 23:16
     - OP
     - RW
     - Mode-register value
   * - MRW i
     - 31:24
     - WAIT
     - RW
     - Cycles to wait after the entry
   * - ECC_CTRL
     - 0
     - SCRUB_EN
     - RW
     - While 1 and ECC is on, the scrubber reads one line of the range every SCRUB_RATE cycles
   * - ECC_CTRL
     - 1
     - INIT_START
     - W1P
     - Starts memory initialization of the range (ignored with ECC off, which then only sets INIT_DONE)
   * - ECC_CTRL
     - 2
     - CNT_CLEAR
     - W1P
     - Clears ERR_CE_COUNT and ERR_UE_COUNT
   * - ECC_CTRL
     - 11:8
     - DRAIN_AFTER
     - RW
     - Refused ECC cache lookups after which writes are drained while an ECC write-back is outstanding
       (reset 4, 0 acts as 1). See "Waiting for a line".
   * - ECC_CTRL
     - 16
     - INIT_BUSY
     - RO
     - Memory initialization is in progress
   * - ECC_CTRL
     - 17
     - INIT_DONE
     - RO
     - The last initialization has finished, cleared by INIT_START
   * - ECC_CTRL
     - 18
     - FLUSH_BUSY
     - RO
     - An ECC cache flush is in progress
   * - ERR_INFO
     - 7:0
     - SYNDROME
     - RO
     - Syndrome of the logged word (0x7F for a poisoned word)
   * - ERR_INFO
     - 8
     - UE
     - RO
     - 1 uncorrectable or poisoned, 0 corrected
   * - ERR_INFO
     - 13:12
     - SOURCE
     - RO
     - 0 port read, 1 RMW fill, 2 scrub read
   * - ERR_INFO
     - 18:16
     - PORT
     - RO
     - Port of a port read, 0 for internal reads
   * - ERR_INFO
     - 30
     - OVERFLOW
     - RO
     - Another error arrived while VALID was 1
   * - ERR_INFO
     - 31
     - VALID
     - W1C
     - The log holds an error. Writing 1 clears VALID and OVERFLOW so that the next error is logged.
   * - CNT_CTRL
     - 0
     - CLEAR
     - W1P
     - Clears every counter one cycle after the write
   * - CNT_CTRL
     - 1
     - FREEZE
     - RW
     - While 1, no counter changes

The interrupt output irq is registered. In each cycle it shows the OR of INT_STATUS AND INT_ENABLE as
those registers stood in the cycle before, so it follows a change of either register one cycle later. A
write to INT_STATUS or INT_ENABLE with its access phase in cycle A therefore shows on irq from cycle
A + 2. A source event in the same cycle as a write that clears its bit leaves the bit set.

Counters
~~~~~~~~

Every cycle of ``clk`` is counted in CNT_TOTAL and in exactly one of seven categories: CNT_RD_DATA,
CNT_WR_DATA and the five idle causes CNT_IDLE_REF, CNT_IDLE_TURN, CNT_IDLE_BANK, CNT_IDLE_CMD and
CNT_IDLE_NOREQ, which are the categories of memory efficiency of the SDRAM controller tutorial. The seven
therefore add up to CNT_TOTAL_LO, modulo 2^32.

The data bus is followed on the command timeline. A RD issued in cycle T makes cycles T to T + B - 1 busy
with read data, and a WR or MWR makes them busy with write data, where B is 4 for a BL32 command and 2 for
a BL16 command (``phy_cmd_bl32``). These are the cycles of the burst's data on ``phy_rd_*`` or ``phy_wr_*``
moved back by RDLAT or WDLAT, and the timing rules keep the windows of two commands apart, so CNT_RD_DATA
is B times the RD commands and CNT_WR_DATA is B times the WR and MWR commands counted. MRR data is not
counted as busy. A cycle that is not busy is idle, and its cause is the first that applies in this list:

#. Refresh, while STATUS.RUNNING is 0. This covers the cycles before initialization ends, a quiesce
   and a frequency switch.
#. No request, while the read queue and the write queue hold no entry. Power-down and self-refresh are
   entered only in this state, so their cycles count here until a request arrives.
#. Refresh, in the cycles from a REFAB to the end of RFCAB, from a REFPB to the end of RFCPB, and from an
   SRE to the end of XSR after the SRX, on either rank. The cycle of the command itself is included, and
   the windows of the active timing set are used.
#. Turnaround, in the WDLAT + B + WTRL cycles from the last column command when it was a WR or MWR and a
   read is queued, and in the RTW cycles from the last column command when it was a RD and a write is
   queued.
#. Bank conflict, while no queued entry has its row open. The first cycle after both queues were empty
   is not counted here but as command bus, because the row state of a new entry is known a cycle later.
#. Command bus, otherwise: an entry with an open row waits for the pick pipeline, a column-to-column gap,
   a rank switch or a power-down exit.

The byte counters split by the burst size in CFG.BL32 at the time. A masked write byte is one with its
``phy_wr_mask`` bit at 1 in a write data beat. A read byte that reaches no port belongs to a read access of
an AXI burst with an OKAY response and is carried by none of the burst's R beats, where a beat carries the
byte lanes of its transfer size from its own address up. The first beat of an unaligned burst therefore
carries the lanes from its address to the end of its transfer-size container. For each such burst the count grows, when the burst is split, by the number
of accesses times the burst size minus the bytes that the burst covers. Reads answered from a queued write
count the same, and error bursts and internal reads do not count.

The read latency of a burst runs from the cycle of its AR handshake to the cycle of its RLAST handshake,
both counted in cycles, and is kept modulo 2^16. While QOS_CFG.CLASS of port p is real-time, CNT_RT_LAT p
keeps the largest latency of the port's read bursts, and CNT_RT_LATE p counts the bursts whose latency
exceeds CNT_RT_BOUND p.

The event counters count commands on ``phy_cmd_*`` in either slot: RD in CNT_READS, WR and MWR in
CNT_WRITES, ACT in CNT_ACTS, and REFAB and REFPB in CNT_REFS. Internal accesses count like port accesses.

The counters run from reset and wrap at their width, except CNT_RT_LAT, which only grows, and
CNT_TOTAL, which is 64 bits. Every counter steps two cycles after the event or cycle that it counts, and
all of them step on the same edges, so a frozen set is consistent. A write to CNT_CTRL changes the counting
from the cycle after its access phase, so a count taken between two CNT_CTRL writes whose access phases are
at cycles A and B (FREEZE written 0 at A, 1 at B) holds B - A cycles in CNT_TOTAL and the categories and
events of cycles A - 1 to B - 2. To read one consistent set, write FREEZE = 1, read the counters, then
write FREEZE = 0. CLEAR leaves CNT_RT_BOUND unchanged and sets every other counter to zero, which reads
from the second cycle after its access phase until the counter next steps. Read CNT_TOTAL_LO before CNT_TOTAL_HI, because the read of the low word captures the high word,
so the two reads form one 64-bit value.

Timing sets
~~~~~~~~~~~

The controller runs from an active copy of one timing set. The copy is loaded from set 0 when
``phy_init_start`` rises and from the target set at a frequency switch, so you can write every set at
any time and a write takes effect only at the next load. After reset the active copy holds the reset
value of set 0. Fields 30 and 31 are stored but not used.

.. list-table::
   :header-rows: 1
   :widths: 10 18 24 24 24

   * - Field
     - Name
     - Set 0 reset (575 MHz)
     - Set 1 reset (400 MHz)
     - Set 2 reset (200 MHz)
   * - 0
     - RCD
     - 11
     - 8
     - 4
   * - 1
     - RPPB
     - 11
     - 8
     - 4
   * - 2
     - RPAB
     - 13
     - 9
     - 5
   * - 3
     - RAS
     - 25
     - 17
     - 9
   * - 4
     - RC
     - 35
     - 24
     - 12
   * - 5
     - RRDL
     - 3
     - 2
     - 1
   * - 6
     - RRDS
     - 3
     - 2
     - 1
   * - 7
     - FAW
     - 12
     - 8
     - 4
   * - 8
     - CCDL
     - 4
     - 4
     - 4
   * - 9
     - CCDS
     - 2
     - 2
     - 2
   * - 10
     - WTRL
     - 6
     - 4
     - 2
   * - 11
     - WTRS
     - 4
     - 3
     - 2
   * - 12
     - RTW
     - 12
     - 10
     - 7
   * - 13
     - WR
     - 20
     - 14
     - 7
   * - 14
     - RTP
     - 5
     - 3
     - 2
   * - 15
     - CCDMW
     - 16
     - 16
     - 16
   * - 16
     - RKRD
     - 2
     - 2
     - 2
   * - 17
     - RKWR
     - 2
     - 2
     - 2
   * - 18
     - RFCAB
     - 162
     - 112
     - 56
   * - 19
     - RFCPB
     - 81
     - 56
     - 28
   * - 20
     - PBR2PBR
     - 52
     - 36
     - 18
   * - 21
     - REFI
     - 2244
     - 1561
     - 780
   * - 22
     - REFIPB
     - 280
     - 195
     - 97
   * - 23
     - XP
     - 5
     - 3
     - 2
   * - 24
     - XSR
     - 166
     - 115
     - 58
   * - 25
     - SR
     - 9
     - 6
     - 3
   * - 26
     - MRW
     - 6
     - 4
     - 2
   * - 27
     - MRD
     - 9
     - 6
     - 3
   * - 28
     - RDLAT
     - 17
     - 13
     - 9
   * - 29
     - WDLAT
     - 7
     - 5
     - 4

WDLAT must lie between 4 and 17, because the write data path fetches each beat three cycles
ahead and keeps at most eight issued writes waiting.

Every minimum distance of the timing rules must be at most 1,024 cycles, whether it is one field
(such as RFCAB or XSR) or a sum (such as WDLAT + B + WR, and for a bank closed by auto-precharge
RAS + RPPB, B + RTP + RPPB and WDLAT + B + WR + RPPB). The bank unit times these distances with
10-bit counters, and a larger distance is timed as 1,024 cycles. REFI, REFIPB, MRW and MRD are not
limited by this rule.
