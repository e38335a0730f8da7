Ardara-DDRC test plan
=====================

The block is verified by unit testbenches for the hardest units and by one top-level testbench that drives
the eight AXI ports and the APB port and puts a behavioral device model behind the slot interface. Every
test is self-checking, runs on fixed seeds, and ends with a line of the form ``N passed, N failed``.
``make test``, which CI runs, takes the whole list in ``dv/tests/cases/regress.txt``. It runs every seed
of every case in Verilator and the first seed of each case in the simulator, and prints the simulator runs
that it leaves out. ``make regress`` runs every case and seed in both simulators and is run before a
release. The checks of a case are the same in both simulators, so a later seed is checked by Verilator in
CI and by both simulators before a release.

Timing set
----------

Every test uses the timing set below unless it says otherwise. The core times are those of a 16 Gb LPDDR5
die: tRCD 18 ns, tRPpb 18 ns, tRPab 21 ns, tRAS 42 ns, tRC 60 ns, tRRD 5 ns, tFAW 20 ns, tWR 34 ns, tRTP
7.5 ns, tWTR_L 10 ns, tWTR_S 6.25 ns, tRFCab 280 ns, tRFCpb 140 ns, tpbR2pbR 90 ns, tREFI 3,904 ns, tREFIpb
488 ns, tXP 7.5 ns, tXSR 287.5 ns, tSR 15 ns, tMRW 10 ns and tMRD 14 ns. Times are converted to cycles by
rounding up, except REFI and REFIPB, which are maximum intervals and are rounded down. Read and write latency
are 14 and 7 cycles at 575 MHz, 10 and 5 at 400 MHz, and 6 and 4 at 200 MHz. The device model adds a fixed
read delay of 3 cycles, which RDLAT includes. The gaps that have no time in ns (CCD, RTW, CCDMW, rank switch)
are set in cycles. RTW is RL + B - WL + 1.

.. list-table:: Timing set in cycles (set 0 at 575 MHz, set 1 at 400 MHz, set 2 at 200 MHz)
   :header-rows: 1

   * - Field
     - 575 MHz
     - 400 MHz
     - 200 MHz
   * - RCD, RPPB
     - 11
     - 8
     - 4
   * - RPAB
     - 13
     - 9
     - 5
   * - RAS
     - 25
     - 17
     - 9
   * - RC
     - 35
     - 24
     - 12
   * - RRDL, RRDS
     - 3
     - 2
     - 1
   * - FAW
     - 12
     - 8
     - 4
   * - CCDL
     - 4
     - 4
     - 4
   * - CCDS
     - 2
     - 2
     - 2
   * - WTRL
     - 6
     - 4
     - 2
   * - WTRS
     - 4
     - 3
     - 2
   * - RTW
     - 12
     - 10
     - 7
   * - WR
     - 20
     - 14
     - 7
   * - RTP
     - 5
     - 3
     - 2
   * - CCDMW
     - 16
     - 16
     - 16
   * - RKRD, RKWR
     - 2
     - 2
     - 2
   * - RFCAB
     - 162
     - 112
     - 56
   * - RFCPB
     - 81
     - 56
     - 28
   * - PBR2PBR
     - 52
     - 36
     - 18
   * - REFI
     - 2244
     - 1561
     - 780
   * - REFIPB
     - 280
     - 195
     - 97
   * - XP
     - 5
     - 3
     - 2
   * - XSR
     - 166
     - 115
     - 58
   * - SR
     - 9
     - 6
     - 3
   * - MRW
     - 6
     - 4
     - 2
   * - MRD
     - 9
     - 6
     - 3
   * - RDLAT
     - 17
     - 13
     - 9
   * - WDLAT
     - 7
     - 5
     - 4

The utilization targets use the BG organization with BL32 and one rank, except in
``top_util_seq_streams_2r_k30``. ``top_util_seq`` and ``top_util_rand`` use per-bank refresh, and the cases
with separate streams keep every register but the timing sets and the mode-register table at its reset
value, all-bank refresh included, except for the settings that their plusargs name.

Targets
-------

.. list-table::
   :header-rows: 1

   * - Target
     - Limit
     - Measured by
   * - Idle page-hit 64 B read, AR handshake to first R beat, beyond RDLAT
     - at most 12 cycles
     - ``make test`` case ``top_lat_idle``
   * - Sequential 64 B reads from four ports, interleaved map
     - at least 85% data-bus utilization
     - ``make test`` cases ``top_util_seq`` and ``top_util_seq_streams_*``
   * - Random 64 B reads and writes, 2:1, 16 banks, refresh included
     - at least 60% data-bus utilization
     - ``make test`` case ``top_util_rand``
   * - Real-time 64 B read with seven ports saturating, ECC off and on
     - the bound in the design document
     - ``make test`` cases ``top_rt_*`` with ECC off, ``top_rt_ecc_*`` and ``top_ecc_rt_reserve`` with ECC on

Tests
-----

The top-level testbench (``dv/tb``) programs the three timing sets, the static configuration, a
mode-register table (two MRW entries on every rank and one MRR on rank 0) and the QoS settings (port 0
real-time, port 1 low-latency), starts initialization and waits for ``STATUS.RUNNING``. Unless a test says
otherwise it uses the BG organization, one rank, the interleaved map, BL32, ECC off, 16 row bits and all-bank
refresh, and the page policy is the seed modulo 3.

The reference model is a shadow memory. A write becomes the required value of its bytes at its B response.
A read byte may hold the value required at the read's AR handshake, or the value of any write to that byte
that overlapped the read in time. The bus models fail on any other value, on a response that was never
requested, on a wrong RRESP, BRESP or RLAST, on per-ID order, and on a transaction left without a response
at the end. The device model fails on every violation of the timing rules of the specification, on a command
while ``rst_n`` is low, on a write beat off its exact cycle, and on a refresh interval out of its bounds.
It also models power-down, self-refresh and the frequency change. It refuses any command but PDX or SRX
in those states, checks XP, XSR and SR, suspends the refresh interval from SRE to SRX and restarts it at
SRX, and accepts a frequency-change request only while every rank is in self-refresh and no data is due.
From the acknowledge on, it checks every rule with the new set. A test can place the acknowledge a given
number of cycles after the request rises or falls, and the model then takes the new set only when the
request is high in the acknowledge's first cycle. A repeated initialization without reset leaves the
device model's banks, refresh windows and mode registers as they were, because it neither resets nor
refreshes the device. The model takes set 0 when ``phy_init_start`` rises. Every rule is measured from the
issue cycle of the earlier command with the set that is active at the later one, so from either change
on the new set also applies to the commands issued before it. At a repeated initialization the refresh
interval in progress ends with its own length and the next one takes set 0's. The model accepts that
change anywhere from the rise of ``phy_init_start`` to the first command of the mode-register table.

With ECC on, the device model reads a never-written unit as zero, whose check bytes are zero, unless a test
says otherwise, and the reference model then requires never-written bytes to read as zero. Tests place bit
errors in stored data words and stored check bytes through the address map, and the reference model expects
SLVERR on every beat that carries a word with an uncorrectable or poisoned error. A sub-word write goes
through read-modify-write, so the model expects its merged words back with OKAY, and poison only where the
fill was uncorrectable.

.. list-table:: Top-level tests
   :header-rows: 1
   :widths: 22 78

   * - Case
     - What it checks
   * - ``top_smoke``
     - ID and VERSION, PSLVERR on an undefined address and on a CFG write while running, full-line writes and
       reads on every port, narrow, unaligned and WRAP bursts read back, every control output known 16
       cycles after reset
   * - ``top_rand_all``
     - 500 random bursts per port on all eight ports (INCR and WRAP, all sizes, lengths up to 64, random
       strobes, four IDs, random valid gaps and ready back-pressure), a quarter in a 16 KB region that all ports
       share
   * - ``top_rand_start``
     - The smoke sequence and random traffic, started from a random initial state of the controller
   * - ``top_err_resp``
     - FIXED bursts get SLVERR, bursts at the data limit and at the top of the address space get DECERR, their
       W data is accepted, and good traffic on the same IDs completes before and after
   * - ``top_same_id_ranks``
     - Two ranks. Same-ID reads that miss on rank 0 alternate with hits on rank 1, the device must see a rank 1
       read ahead of an older rank 0 read, and R order per ID is checked
   * - ``top_axi_long``, ``top_axi_long_ecc``
     - Two ranks, ECC off (seed 1) and on (seed 2). Every port writes whole 4 KB pages of its own regions in
       both ranks with 256-beat bursts, and four ports fill a shared region the same way. Each port then reads
       one whole page of each rank and sends 40 random bursts: INCR bursts of 65 to 256 beats, WRAP bursts of
       2, 4, 8 and 16 beats and short INCR bursts, with full and narrow sizes, unaligned starts, random
       strobes and IDs from 0 to 255. No INCR burst crosses a 4 KB boundary. Every fourth burst is a read with
       the port's stream ID, alternating ranks, so same-ID reads must return in AR order across ranks. Port 2
       then reads eight whole pages of rank 0, each followed by a 64 B read of rank 1 with the same ID. With
       ECC off, ports 3 to 7 load rank 0 with row-missing reads, and the slot interface must show at least one
       rank 1 RD ahead of the last RD of its older page read. With ECC on the load is left out, because its
       fills would keep rank 1 busy too, and the count is only printed. Last, each port reads and writes a long INCR burst across a 4 KB boundary, a WRAP burst of 3, 5, 32 or 256
       beats and a WRAP burst whose start is not aligned to its size, between good reads of one ID. These
       must get SLVERR on every beat with zero data, or on B, in their ID's order. No R burst may be
       interleaved, every port's B responses must follow its AW order, and the case fails if a burst kind,
       WRAP length or ID band was not sent. With ECC on nothing may be logged, and after a flush every stored
       check byte of the regions must match its data. The most read bursts open at one port, from the AR
       handshake to RLAST, is printed
   * - ``top_reset_mid``
     - Reset under random traffic (no ready, no PREADY and no PHY command while ``rst_n`` is low), accesses
       presented in the first cycle after reset, then the continuous map and BL16 programmed before
       initialization, the first-cycle write read back, and random traffic
   * - ``top_partial_then_read``
     - Partial writes followed at once by reads of the same line from the same and another port on an idle
       controller, each within 5,000 cycles
   * - ``top_phy_drop``, ``top_phy_stray``
     - The device model drops one read burst or adds a stray beat while reads are outstanding. Reads get
       SLVERR, STATUS and INT_STATUS show the fault, irq rises and clears, and later traffic is correct
   * - ``top_irq_registered``
     - A refused FREQ_START (target 3) is the interrupt source. The case first reads INT_STATUS back to back
       at every offset from the write to find the cycle in which INT_STATUS.FREQ_ERR is set. It then
       follows INT_STATUS and INT_ENABLE from the APB writes and that cycle, and checks in every cycle that
       irq equals the OR of INT_STATUS AND INT_ENABLE of the cycle before and that irq changes at most once,
       at a rising clock edge. The events come with the bit enabled and disabled, and with INT_ENABLE and
       INT_STATUS writes that take effect at every offset from the event's edge that the bus can place,
       the same edge included. Every INT_STATUS read must match the followed value
   * - ``top_cov_ecc_fill_fault``
     - ECC on: cold reads, one at a time, with the next read burst dropped once the ECC cache has offered
       its fill. The fill must end with a faulty beat and be requested again, STATUS.PHY_FAULT is set,
       and the same lines read back and later random traffic are correct
   * - ``top_cov_ecc_flush_busy``
     - ECC on: CTRL.ECC_FLUSH written while all eight ports send random traffic, so the flush takes every
       other lookup slot and refuses those requests. FLUSH_BUSY falls after the traffic, and after a second
       flush every stored check byte of the checked regions matches its data
   * - ``top_lat_idle``
     - Idle page-hit 64 B read latency beyond RDLAT, worst of eight samples
   * - ``top_util_seq``
     - Four ports read one sequential stream of 64 B lines, BG, one rank, BL32, per-bank refresh, utilization
       over 25,000 cycles
   * - ``top_util_rand``
     - Eight ports issue random 64 B reads and writes (2:1) over 256 MB in the same configuration
   * - ``top_util_seq_streams_k20``, ``top_util_seq_streams_k26``
     - Ports 0 to 3 each read their own stream of sequential 64 B lines (ARLEN 3, ARSIZE 4, INCR, ID 0)
       upwards from p x 2^k, with k from ``+stream_shift`` (20 or 26), so the streams share banks in
       different rows. Each port keeps 16 bursts offered or outstanding with RREADY high. Every register
       but the timing sets and the mode-register table is at its reset value. After 3,000 cycles the
       share of a 20,000-cycle window with read data must be at least 85%. The share outside the RFCAB
       of the window's refreshes is printed too, with each RFCAB counted from RDLAT after its REFAB.
       Every line is given random data in the device model and the reference model before it is read, so
       every read byte is checked. ``+row_bits`` sets the row width, which k = 30 needs to keep port 3
       below the data limit
   * - ``top_util_seq_streams_qos_k24``, ``top_util_seq_streams_pb_k28``, ``top_util_seq_streams_ids_k30``,
       ``top_util_seq_streams_qos_pb_k26``, ``top_util_seq_streams_timer_k26``,
       ``top_util_seq_streams_2r_k30``
     - The same streams and target, with k as in the name and one or two settings away from the reset
       values:
       ``+stream_qos`` keeps the testbench's QoS classes (port 0 real-time with deadline 400, port 1
       low-latency), ``+stream_per_bank`` selects per-bank refresh, ``+stream_ids`` gives each burst the
       ID of its line index modulo 16, ``+stream_page_timer`` selects the idle-timer page policy and
       ``+stream_two_ranks`` two ranks. With two ranks and 16 row bits the rank is ``A[31]``, so at k = 30
       ports 0 and 1 read rank 0 (rows 0 and 32,768) and ports 2 and 3 read rank 1 in the same rows, and
       the case fails unless both ranks see RD commands in the window. The start of every stream is
       printed with its rank and row
   * - ``top_util_rand_held``
     - BL16 and otherwise the reset values. Every port reads 128 B bursts at random addresses with 16
       bursts offered or outstanding, and port 7 holds RREADY low for 15,000 cycles. The reads finished
       per port in that window are printed. Each of ports 0 to 6 must finish a read at least once every
       2,000 cycles of the window, and after port 7 is released every read must complete with its data
   * - ``top_freq_switch``
     - Random traffic while the controller switches to set 1, set 2 and back to set 0
   * - ``top_rt_*``
     - Port 0 is real-time and reads random 64 B lines, with one, two or four reads outstanding, while
       ports 1 to 7 saturate the controller with row-missing reads, full and partial writes and same-line
       write, read and write chains. Each entry sets the deadline (0 or 128), one or two ranks, all-bank
       or per-bank refresh, the 575 MHz or 400 MHz set and the refresh limit. The testbench computes the
       bound of the design document from the programmed set, checks every read from the AR handshake to
       its last R beat against it, and prints the worst latency beside the bound. Each further outstanding
       read adds one precharge-activate and its own additions, and because the case cannot tell which reads
       are ahead, each is taken to carry the additions of the read checked, so N outstanding reads add
       (N - 1) x precharge-activate and N times the additions. ``top_rt_mid_2r_ab_575``
       and ``top_rt_d0_2rd_2r_ab_400`` also read the chain lines and add the blocking-write terms, and
       ``top_rt_mid_4rd_maxrd_575`` programs QOS_CFG.MAX_RD to the number of outstanding reads.
       ``top_rt_d0_rdbg_575`` runs the other ports with reads only, which separates write-related faults
   * - ``top_rt_ecc_*``
     - The ``top_rt_*`` settings with ``+rt_ecc``: ECC on with a zero background, and the scrubber reading
       the whole data range every 500 cycles (``+rt_scrub_rate``). Every read is checked against the
       bound of the design document for the case with one ECC fill and one write-back added, for example
       469 cycles at deadline 0 with one rank at 575 MHz. Each further outstanding real-time read adds one
       precharge-activate and its own fill and write-back, so with four reads outstanding the fill and
       write-back are counted four times (1,135 cycles at deadline 0, one rank, per-bank refresh, 575 MHz,
       ``top_rt_ecc_d0_4rd_pb_575``). After the run no corrected error may be logged, ECC-region reads and
       writes must have reached the device (counted with one rank only), and after a flush every stored
       check byte of the chain lines must match its data. ``top_rt_ecc_d0_rdbg_575`` runs the other ports
       with reads only, so no ECC line becomes dirty and only fills reach the ECC region
   * - ``top_rt_ecc_modes``
     - The same with random bursts of every kind on ports 1 to 7 and modes that the seed chooses. Seeds 1
       to 4 cover one and two ranks, per-bank and all-bank refresh, 64 B and 32 B bursts (and so both ECC
       line sizes), the three maps, the three page policies and the three timing sets. The design
       document gives no bound for a 64 B read in 32 B bursts, so with 32 B bursts the worst latency is
       reported and not checked. The check-byte audit covers the 16 KB region that all ports share
   * - ``top_rt_ecc_subword``
     - ECC on, one rank, all-bank refresh, 575 MHz. Ports 2 to 7 saturate the controller as in ``top_rt_*``.
       Port 1 is best-effort and writes part of a new line (one narrow beat, or a 64 B burst with 30% to 90%
       of its strobes), and as soon as its B response arrives port 0 reads the whole line. Every line lies
       in a new row and a new ECC line, so the read waits for the write, the write for its RMW fill and the
       fill for an ECC fill. The case runs 30,000 cycles at deadline 0 and then at deadline 128
       (``+rt_cycles``), with one real-time read outstanding. The testbench watches the PHY commands and
       counts a read as waiting for the write when the line's WR issues after the read's AR handshake. At
       least 10 reads of each phase must wait. Every read is checked against the ECC-on bound of the design
       document as the testbench computes it for the deadline of the phase, and each phase prints its worst
       latency and the bound. The bound is the design document's ECC-on bound for one outstanding read with
       its sub-word write term, the term for older reads of the line and the term for a line past the limit of 12, 1,750 cycles at deadline 0 and 1,878 at deadline 128. After a flush the check bytes of the written lines must match their data
   * - ``top_rt_ecc_subword_2r``
     - The same with two ranks at 400 MHz. The lines are in rank 0 and the ECC region in rank 1, so every
       ECC fill switches rank
   * - ``top_rt_ecc_dirty_fill``
     - ECC on, one rank, all-bank refresh, 575 MHz, deadline 0. Each of 40 rounds (``+rt_rounds``) first
       writes 16 whole lines from best-effort ports 1 to 4, one in each of 16 new ECC lines, which is
       below the write watermark, and waits for the queues to empty, so every ECC line holds dirty check
       bytes. Ports 4 to 7 then read lines that these 16 ECC lines cover but whose rows are closed, so they
       need no fill and keep the scheduler in read mode. Port 0 then makes three reads, one at a time, of
       lines whose ECC lines were never cached. Every read must get its ECC fill at the device and meet the
       ECC-on bound at deadline 0. The worst latency, the longest wait from the AR handshake to the fill's RD
       and the largest number of ECC write-backs issued in that wait are printed. After a flush the check
       bytes of the written lines must match their data
   * - ``top_rt_chain``, ``top_rt_ecc_chain``
     - One rank, all-bank refresh, 575 MHz, ECC off and on. Ports 3 to 7 saturate the controller. For
       each new line, port 1 writes the whole line twice with a read of the line from port 2 after each
       write, so that the second write finds the first locked by a forward and does not merge, and then
       one or two narrow writes (sub-word writes with ECC on) follow from ports 1 and 2. Once every B
       response of the chain has arrived, port 0 reads the line. The phases run at deadline 0 and 128.
       Each read is checked against the bound with its blocking-write term, and the testbench counts the
       WR commands of the line that issue between the read's AR handshake and the line's last RD. With
       ECC off at least 10 reads must wait for two or more of them, and the longest chain is printed. With
       ECC on a read waits for at most one write, so at least 10 reads must wait and none may see two
   * - ``top_rt_ecc_evict_rmw``, ``top_rt_ecc_evict_rmw_2r``
     - The ``top_rt_ecc_subword`` sequence with ports 2 to 6 saturating. When the RMW fill of the
       sub-word write issues its RD, port 7 reads 16 lines in 16 other ECC lines, so that the shared ECC
       line would be evicted if the merged write did not hold it. Every read is checked against the ECC-on
       bound with its blocking-write terms, and the reads whose ECC line was filled twice are counted
   * - ``top_rt_ecc_fills_d0_4rd_575``, ``top_rt_ecc_fills_mid_2rd_400``
     - The ``top_rt_ecc_*`` settings with the other ports reading random lines only, each in an ECC line
       that is not cached, while port 0 keeps four (two) real-time reads outstanding. The ECC fills of
       these misses compete with the real-time reads for read entries
   * - ``top_rt_ecc_inherit_lines``
     - ECC on, one rank, 575 MHz, deadline 0 (``+rt_deadline``). Ports 5 to 7 write parts of random lines
       and read random lines, which keeps 12 ECC lines taken. Each of 60 rounds (``+rt_rounds``) makes
       one sub-word write from each of ports 1 to 4 to four new lines in four new ECC lines, then port 0
       reads these four lines and four further lines in new ECC lines, with four reads outstanding. The
       late reads make their writes inherit, which can take lines past 12. The reads behind a write are
       checked against the bound for four outstanding reads with the blocking-write terms, and the other
       reads against the bound for four outstanding reads with the term for a line past the limit of 12
   * - ``top_rt_race_d0_ab_575_lim1``, ``top_rt_race_d0_pb_575_lim1``, ``top_rt_race_d8_pb_400``
     - The ``top_rt_*`` traffic with port 0 reading lines of one bank (``+rt_bank``) and half of the
       other ports' lines in the same bank at random rows, so that activates and precharges for other
       entries meet the real-time read in that bank. The refresh limit is 1 in the first two cases, so
       every refresh is urgent as soon as it is owed. The testbench requires at least one row of that bank
       closed after its ACT before any column command, one precharge and one refresh while a real-time
       read waited, and checks every read against the ECC-off bound
   * - ``top_rt_two_due_chain``, ``top_rt_two_due_write_chain``, ``top_rt_due_hit_stream``
     - Two real-time reads of one bank, the first behind a write, after design review row 66. One rank,
       ECC off, 575 MHz, continuous map, deadline 0 (``+rt_deadline``), AGE 4095, and refresh turned off
       for the window (the case requires that no refresh issues in it). Port 7 keeps bank 0 open at row R0
       with 2 KB reads of the whole row. Ports 1 to 6 then read line L (row R1 of bank 0) four times each,
       the most that their four burst slots allow, so 24 best-effort reads wait where the review has 60.
       After 100 cycles a 4-byte write of L follows, or 18 of them from ports 1 to 6 in
       ``top_rt_two_due_write_chain`` (``+two_due_writes``), which form a chain of 9 write commands. Once
       every B has arrived the hits are stopped, and when the last two of them are left port 0 (real-time)
       reads L (D1) and a line of row R2 (D2), back to back, so that D1 falls due first. The testbench
       requires at the device that no read of L issues before D1 is posted, that R1 opens after D1 is
       posted, that all 24 older reads issue before the first write of L, and that R2 opens only after
       the last write. D1 is checked against the bound for one read with the ECC-off blocking-write
       terms plus one precharge-activate for D2, which carries no additions (1,154 cycles), and D2 against
       the bound for one read plus one precharge-activate and D1's blocking-write terms (1,154 cycles), and
       both latencies are printed. ``top_rt_due_hit_stream`` posts D1 and D2 while the hits
       go on and stops them 100 cycles after D2 has passed its bound. The FAW wait of the review's case is
       not arranged, because only bank 0 is activated in the window
   * - ``top_rt_hot_lines``, ``top_rt_hot_lines_s81`` and four more rows named after their seed
     - ECC on, one rank, all-bank refresh, 575 MHz and the other registers at their reset values. All eight
       ports are real-time, with deadlines of 10, 14, 11, 2, 3, 10, 10 and 4 cycles, and send 120 bursts in
       all, two reads to one write, with up to six bursts waiting or outstanding on each port. Bursts are 1
       to 8 beats long, INCR or WRAP, narrow and unaligned, with IDs 0 to 3. A quarter of the writes have
       random strobes, a fifth write whole 64-bit words and 15% one byte per beat. 60% of the bursts
       start on 2 to 8 hot 64 B lines and the rest anywhere in a 256 KB window at 0x200000. While bursts are
       posted, RREADY and BREADY of every port change in phases of 50 to 400 cycles between high, slow and
       held low. Every read byte is checked against the reference model. Every read burst is held to the
       ECC-on bound of the design document with its blocking-write terms at the port's deadline, plus the
       addition of one further read (1,531 cycles at 575 MHz) for each other read access in flight at its
       AR handshake or arriving during its wait, plus the cycles with RREADY low and the R beats of its port
       in that wait. The wait of a burst is counted once fewer than four older bursts of its port are open,
       because it stays in the AR FIFO until a slot of the burst table is free. The case ends at the first
       read past its bound, and otherwise flushes the ECC cache and compares the check bytes of the window
       with their data. The rows named after a seed run that seed alone. Seeds 81, 90 and 112 stop the
       controller's column commands in Verilator and seeds 221 and 232 in the simulator, whose random
       sequences differ, on the scheduler that held a row for an entry that could not issue
   * - ``top_rt_wb_bar``
     - ECC on, one rank, all-bank refresh, 575 MHz and the other registers at their reset values. All eight
       ports are real-time, port 0 at deadline 2 and ports 1 to 7 at 2, 3, 4, 2, 3, 4 and 2 cycles. Ports 1
       to 7 read four hot 64 B lines in one row of banks 0 and 1, each line in an ECC line of its own. Each
       port takes the lines in turn and keeps six 64 B bursts waiting or outstanding with RREADY high, so
       that a due read that can issue is queued in nearly every cycle and each hot ECC line nearly always
       has a read queued.
       Each of eight rounds (``+bar_rounds``) first makes 12 ECC lines dirty with full-line writes from
       port 0 while nothing else is queued, then starts the hot reads. After 300 cycles port 0 reads four
       lines, with four reads outstanding, whose ECC lines were flushed from the cache. Twelve lines are then
       taken and the other four are pinned by real-time reads, so port 0's lookups are refused and only ECC
       write-backs can free lines for them. The hot reads go on until port 0's reads are done. Port 0's
       lines, the dirty lines and their ECC lines lie outside banks 0 and 1, so that no due miss meets the
       hot rows. Every read byte is checked against the reference model. Every read burst is held to the
       ECC-on bound of the design document at its port's deadline, plus the addition of one further read
       for each read access of any port in flight at its AR handshake or arriving within its front-end
       term and deadline, plus the R beats of its port in its wait, counted as in ``top_rt_hot_lines``. The
       case ends at the first read past its bound. Otherwise every round must issue an ECC write-back, no
       error may be logged, and after a flush the check bytes of every written line must match their data.
       The longest wait of a port 0 read and the longest wait from a port 0 AR handshake to the next ECC
       write-back are printed
   * - ``top_ecc_rt_wb_refresh``, ``top_ecc_rt_wb_refresh_pb``, ``top_ecc_rt_wb_refresh_rfc237``
     - ECC on, 575 MHz, eight banks, continuous map, BL16, open page, REF.LIMIT 0, AGE 765 and
       ECC_CTRL.DRAIN_AFTER 6. Port 6 is real-time at deadline 1,274, ports 1, 3 and 4 are low-latency and the
       others best-effort. ``top_ecc_rt_wb_refresh`` runs two ranks with all-bank refresh, so the port traffic
       stays on rank 0 and the ECC region lies on rank 1. ``top_ecc_rt_wb_refresh_pb`` (``+wbr_per_bank``) runs
       one rank with per-bank refresh. The bench has no random timing sets, so ``top_ecc_rt_wb_refresh_rfc237``
       (``+wbr_rfcab``) runs the two-rank case with RFCAB raised to 237 cycles in set 0. For 40,000 cycles
       (``+wbr_cycles``) every port keeps up to six bursts waiting or outstanding, reads and writes alike, of
       1 to 16 beats, INCR or WRAP, narrow and unaligned, with IDs 0 to 3, anywhere in the first 1 GB (one
       rank: below the data limit). A third of the writes have random strobes, 15% write whole 64-bit words
       and 10% one byte per beat. 5% of the bursts start on four hot 64 B lines. RREADY and BREADY of every
       port change in phases of 50 to 400 cycles between high, slow and held low. A refused lookup of a
       port 6 read then starts real-time ECC write-backs, some of which fall due while a refresh holds
       their rank or bank. Every read byte is checked against the reference model, and the assertions of
       ``dv/sva`` are on, among them the turn rule that an aged write enters write mode within 64 cycles
       (section "Aging and outstanding reads" of the interface specification). At the slot interface the
       testbench measures the longest run of cycles with no command on either rank while a write is known
       to be queued (from its first BVALID cycle until the first WR or MWR of its unit after its AW
       handshake) to a rank, or with per-bank refresh a bank, that no REFAB or REFPB has covered within
       RFCAB or RFCPB. The run must not exceed RFC + D + 2 x (64 + 32) + 4 cycles: a refresh elsewhere
       that the write, an older read of its line or the write-back that frees its ECC line waits for
       (RFCAB, or RFCPB in per-bank mode), the longest distance of the timing rules outside refresh and
       power states (D = max(max(RAS, WDLAT + B + WR, B + RTP) + RPPB, RC, WDLAT + B + WTRL, B +
       max(RKRD, RKWR), RPAB + RCD), 40 cycles here), one rotation of the ECC lookups over the read and
       then the write entries, and the pick. That gives 398, 317 and 473 cycles. Because the slot
       interface does not show whether a queued write holds its ECC line, the limit has to allow a wait
       for a write-back held by a refresh, and the check only catches longer stalls. After the traffic,
       ECC fills and write-backs must have reached the device, no error may be logged, and after a flush
       the check bytes of every written line must match their data. The seeds are 9 and 10, 17 and 20,
       and 1 and 7, on which a real-time write-back falls due while a refresh holds its rank or bank in
       both simulators
   * - ``top_ecc_poison_flip``
     - ECC on. A word is poisoned as in ``top_ecc_rmw_dbe`` and flushed to the device. Each of its 64
       data bits and 8 check bits is then flipped in turn in the device, the word is read and the bit is
       restored. Every read must return SLVERR, because a single-bit error in a poisoned word is
       uncorrectable
   * - ``top_rand_modes``
     - Random traffic on all eight ports in a configuration that the seed chooses: bank organization, one
       or two ranks, map, page policy, burst size, refresh mode, timing set and one of three class mixes
       with regulators. Seeds 1 to 6 take every value of every mode, and the test prints the modes it runs
   * - ``top_qos_token``
     - A regulated port (rate 16/256, depth 8) gets its full bucket at once, never more column commands
       than the depth plus the tokens added since the flood began, and the programmed rate within one
       access, with refresh off
   * - ``top_qos_aging``
     - A best-effort read on port 4 completes while the seven other ports saturate as low-latency ports,
       within AGE + 63 x RC + the real-time bound at deadline 0
   * - ``top_age_wr_load``, ``top_age_wr_load_ecc``
     - Ports 4 to 7 (ECC on: 5 to 7) stream full-line writes, up to eight each in flight, so that the write
       queue stays above WR_LO, while ports 0 and 1 (low-latency) and ports 2 and 3 (ECC on: 2 to 4,
       best-effort) read their own lines with one read in flight. Every read, from the AR handshake to its
       last beat, is held to the aging bound S of the interface specification (section "Aging and
       outstanding reads"), with its turn term, computed from AGE (programmed to 200, below the 255 cycles
       that the pick's age view holds), the scheduler settings and the programmed set. With ECC on the case
       uses 11 ECC lines, so no lookup is refused or waits, and the bound adds the read's own fill F of the
       worst-wait table. The worst wait of each class is printed beside its bound
   * - ``top_insert_age_wr``
     - Four bank groups, interleaved map, no regulators, MAX_RD 0. Ports 0, 1, 3 and 4 (low-latency) each
       keep 12 full-line writes to random lines in flight, and 2,000 cycles later port 7 (best-effort)
       writes one line. Its B must come within AGE + Q_w and the front end of a write after its AW (section
       "Aging and outstanding reads"), computed from the programmed registers and set, and the line is then
       read back against the reference model. The case ends once the B has come or the bound has passed
   * - ``top_insert_age_rd``, ``top_insert_age_ll_rt``
     - AGE 206. Seven ports keep four 256 B reads of random addresses in flight each, and port 3 reads one
       line at a time, 12 lines. In ``top_insert_age_rd`` port 3 is best-effort and the others low-latency,
       and in ``top_insert_age_ll_rt`` port 3 is low-latency and the others real-time with deadline 4,095.
       Every read of port 3, from its AR handshake to its last beat, is held to S of section "Aging and
       outstanding reads" plus the cycles in which a real-time read has waited its deadline since its AR,
       and the case ends once the 12 reads are done or a read has passed its bound
   * - ``top_insert_age_bank_hits``, ``top_insert_age_bank_hits_refi``, ``top_insert_age_bank_misses``,
       ``top_insert_age_bank_misses_be``
     - As ``top_insert_age_rd``, but the seven low-latency ports keep twelve 64 B reads of bank 5 in flight
       each, and every read of port 3 (best-effort) misses that bank. In the hits cases the load reads row
       7 only, so the bank always holds ready hits, many of them aged, and port 3 reads other rows. In
       ``top_insert_age_bank_hits_refi`` REFI of set 0 is programmed to 4,000 cycles, so that no refresh at
       its postponement limit closes the row within S. In the misses cases the load reads random rows of
       the bank, and in ``top_insert_age_bank_misses_be`` the load ports are best-effort as well
   * - ``top_insert_age_bank_flood``, ``top_insert_age_bank_flood_refi4500``,
       ``top_insert_age_bank_flood_noref``
     - One rank, interleaved map, BL32, ECC off, all-bank refresh, REF.LIMIT 8, no regulators. AGE, REF and
       REFI of set 0 are programmed before initialization. From its end the seven ports other than port 4
       (low-latency) each keep up to 16 single-line reads (IDs 0 to 3) of row 64,083 of one bank offered or
       outstanding, so the read queue stays full of hits of that row and some of them are always aged.
       3,000 cycles later port 4 (best-effort) reads one line of row 39,526 of the same bank, its only
       outstanding read. Its wait from the AR handshake to the last beat is held to S of section "Aging and
       outstanding reads", computed from the programmed registers and set. The load keeps posting until the
       read ends or three times S has passed, so the read cannot pass because the load stops, and the wait
       is printed beside S. ``top_insert_age_bank_flood`` uses four bank groups, bank 14, AGE 169 and REFI
       3,146, and ``top_insert_age_bank_flood_refi4500`` REFI 4,500. ``top_insert_age_bank_flood_noref``
       uses 8 banks, bank 6, AGE 146 and REF.EN 0, and it also checks that no refresh is issued. Every other
       read's data are checked against the reference model
   * - ``top_insert_age_rt_subword``
     - ECC on. Ports 0 to 3 (real-time, deadline 4,095) each keep four 256 B reads of random addresses in
       flight, more accesses than the read entries that the fill reserve leaves. Port 5 writes four bytes of
       one word in each of 6 random lines, two writes in flight, and port 7 (best-effort) reads 6 random
       lines one at a time. Port 7's reads are held to W_BE of section "Waiting for a line" from the AR
       handshake to the first beat, and port 5's writes to the same figure from AW to B. W_BE is millions of
       cycles, so the case fails as undecided if the reads and writes are not all done 120,000 cycles after
       they are posted. Read data are checked against the reference model, and port 5's lines are read back
   * - ``top_insert_age_rt2``
     - AGE 0, so every port that waits at the insert is aged. Ports 2 to 7 (low-latency) keep four 256 B reads
       of random addresses in flight each. Ports 0 and 1 (real-time, deadline 256) post one 64 B read each in
       the same cycle, 150 pairs, and at least half the pairs must be taken in one cycle at the AR handshake.
       Every real-time read is held to the real-time bound of the design document with one further real-time
       read ahead and the front-end term 2 + 2k for k = 2 real-time ports
   * - ``top_insert_age_held_wr``
     - ECC on. Ports 1 to 4 (low-latency) keep 12 full-line writes of 16 lines each in flight, so the case
       uses 9 ECC lines and no lookup is refused. Port 7 (best-effort) writes four bytes of line L, and half
       an AGE later port 0 (low-latency) writes four other bytes of L, so port 0's write is queued first and
       port 7's write, which never merges, is held until it issues. Port 7's B must come within the write
       bound (AGE + Q_w and the front end) plus the wait of the awaited write, which holds its ECC line within
       H, ends its RMW fill within Q and issues as an aged write within Q_w, plus Q_w for the retry. The line
       is read back against the reference model and its check bytes are compared with its data
   * - ``top_qos_max_rd``
     - Port 5 with MAX_RD = 2 never has more than two reads between RD and the last data beat at the PHY
   * - ``top_qos_ll_latency``
     - Latency of a low-latency port under best-effort saturation, printed, and lower on average than
       the best-effort ports'
   * - ``top_id_return``
     - A row-hit read with ID 2 returns ahead of an older row-missing read with ID 1 on one port, a later
       ID 1 hit still returns after the older ID 1 read, and no R burst is interleaved
   * - ``top_id_slot_free``
     - Port 0 reads back to back with eight IDs, as a real-time port, while the other seven ports
       saturate. An AR that waits while fewer than four bursts of the port are unfinished reaches the
       split within 3 cycles (the front-end term of the bound), and at least 20 bursts are split while a
       finished burst is younger than an unfinished one
   * - ``top_freq_multi``, ``top_freq_multi_2r``
     - Six switches among the three sets under random traffic on all eight ports, one and two ranks.
       STATUS, INT_STATUS.FREQ_DONE and the device's set follow each switch, and nothing is lost or
       duplicated
   * - ``top_freq_ref_rt``
     - A switch started while per-bank refreshes sit at the postponement limit and a real-time read is
       10 cycles from its deadline. The read meets its bound and no refresh rule is broken
   * - ``top_freq_reset``
     - Reset once the switch has raised the frequency-change request, accesses in the first cycle after
       reset, initialization again and a data check
   * - ``top_cov_freq_err``
     - A switch to set 3, a second start while a switch runs, and a switch whose PHY acknowledge is
       withheld past ``FREQ.TIMEOUT`` under traffic on four ports. STATUS.FREQ_CAUSE reads 2, 1 and 3,
       INT_STATUS.FREQ_ERR is set each time, the running switch still completes, the timed-out one leaves
       the old set active at the controller and the device, and later traffic is correct
   * - ``top_freq_ack_edge``
     - FREQ.TIMEOUT is 204 and four ports keep light traffic. Each switch from set 2 to set 0 has the
       device model's acknowledge rise a fixed number of cycles after ``phy_freq_req`` rises (201 to 206), or
       2 cycles after it falls. Where the request is high in the acknowledge's first cycle, the switch must
       complete on set 0 (INT_STATUS.FREQ_DONE, STATUS.ACTIVE_SET and the device's set), and the request
       must fall three cycles after the acknowledge when that is inside the time-out. Otherwise the switch
       must time out (FREQ_CAUSE 3) on set 2, with the request held for at least FREQ.TIMEOUT cycles. No
       device-model violation may follow a switch, and every switch back to set 2 also checks the fall
       three cycles after its acknowledge
   * - ``top_reinit_refresh``
     - One rank, REF.LIMIT 2, and a table of an MRW of MR 0x0A on rank 0 followed by its MRR. The PHY holds
       ``phy_init_done`` high from the first initialization. After a quiesce the case waits for a REFAB to
       rank 0 and writes CTRL with QUIESCE and INIT_START so that its access phase comes 4, 10, 40, 100 or
       150 cycles after it, and 6 cycles after it once more after a switch to set 1 and back. No command may
       reach the rank within RFCAB of its REFAB, at the slot interface or in the device model. Each round's
       new MRW value must reach the device and MRR_DATA, refresh must stay within REF.LIMIT, and traffic
       after the last round is checked
   * - ``top_reinit_slow_set``, ``top_reinit_slow_set_pb``, ``top_reinit_slow_set2``, ``top_reinit_slow_set2_pb``
     - One rank and REF.LIMIT 8, with all-bank or per-bank refresh. The PHY holds ``phy_init_done`` high
       from the first initialization. A switch to set 1 or set 2 is followed by 10,000 cycles of random
       traffic on all ports, so that refreshes are postponed, and a quiesce. The case then writes CTRL
       with QUIESCE and INIT_START so that its access phase comes 4 cycles after a refresh of rank 0, and
       in a second round 8 cycles before the slow set's gap (RFCAB, or PBR2PBR per bank) would end.
       ``phy_init_start`` must rise within set 0's gap of that refresh, and from then on no command may
       break a rule of set 0, counted from the commands before it too. Each round's new MRW value must
       reach rank 0, set 0 must be active at the controller and the device, and later traffic is checked
   * - ``top_reinit_slow_set2_pb_l1``, ``top_reinit_slow_set2_pb_l0``
     - One rank, per-bank refresh, REF.LIMIT 1 or 0 and PWR.PD_IDLE 48, so an idle rank pulls in no refresh
       and its owed count sits at 0 between intervals. Each of 660 rounds switches to set 2 (REFIPB 97), runs
       a few accesses on four ports, quiesces and writes CTRL with QUIESCE and INIT_START so that its access
       phase comes from 28 cycles before to 4 cycles after an end of rank 0's interval, one offset per round.
       The rise of ``phy_init_start`` therefore falls on both sides of an interval end. The PHY answers at
       once, 20 or 400 cycles after the rise, in turn for each sweep of the offsets. The case counts rank
       0's intervals at the slot interface from the cycle before the switch's SRX, and the interval in
       progress at the rise keeps set 2's length. The owed count must stay within max(L, 1) and -L, and at
       0 or above from PD_IDLE cycles after STATUS.QUIESCED to the end of the quiesce. No interval may end
       in the cycle of the rise or the three before it, no refresh may be owed at the rise, and no command
       may come within G of the rise (166 cycles at set 0). The device model must log no violation, each
       round's MR 1 value must reach rank 0, MRR_DATA must be valid and set 0 must be active
   * - ``top_reinit_insert``
     - One rank and no quiesce. On an idle controller port 2 presents a 64 B read and port 5 a 64 B write,
       both handshaked in one cycle, and CTRL.INIT_START is written with its access phase from 2 cycles
       before to 12 cycles after that handshake, one offset per round (offset 1 is the cycle after it).
       The PHY answers at once, 40 or 400 cycles after the rise of ``phy_init_start``. No RD, WR or MWR
       may be issued from the rise to the last command of the mode-register table, and no command within
       G of the rise. Both accesses must complete with the data of the reference model, and every written
       line is read back after a final quiesce has drained the queues. Each round's MR 1 value must reach
       rank 0, and the device model must log no violation. The case prints for each round whether the read
       and the write were issued before the rise or after the table
   * - ``top_pwr_states``, ``top_pwr_states_2r``
     - Bursts of traffic with idle gaps, power-down after 24 idle cycles and self-refresh after 400, on
       one rank and on two ranks with per-bank refresh. Every rank enters both states, and the device
       model checks XP, XSR, SR and the refresh interval
   * - ``top_pwr_entry_race``
     - Power-down, then self-refresh, with a second page-hit read queued at every offset from 12 cycles
       before the entry is chosen to 2 after. No PDE or SRE may be offered while the rank has an access
       queued, and the reads of the race window keep the bound of a read queued before the entry
       (12 + XP, or 12 + XSR + RCD). A second phase watches the slot interface for the PDE or SRE of
       rank 0 after a row-opening read and queues the page-hit read so that its AR handshake falls from
       2 cycles before the entry to 12 after it. Each read handshaked at or after the entry keeps the
       bound of a read queued after it (12 + 2 x XP, or 12 + SR + XSR + RCD, from the programmed set).
       A read handshaked up to XP or SR cycles before an issued entry, in either phase, may be queued on
       either side of it and keeps the same larger bound. Both entries must see a read within their exit
       wait. A power-down sample in which a refresh closed the row is taken again
   * - ``top_pwr_latency``
     - Idle page-hit read latency with power-down off (at most 12 cycles beyond RDLAT) and on (at most
       12 cycles plus the wake-up cost)
   * - ``top_freq_ref_hold``, ``top_freq_ref_hold_pb``
     - A frequency switch under traffic on four ports whose PHY acknowledge comes (2 x REF.LIMIT + 1)
       refresh intervals and 64 cycles after the request, with REF.LIMIT 0 and all-bank refresh, and with
       REF.LIMIT 2 and per-bank refresh, so that refresh stays held while the unit's count passes the
       limit. The switch must complete, the owed count of the device model outside self-refresh must stay
       within REF.LIMIT (1 with a limit of 0), and refreshes must resume within two intervals of the new set
   * - ``top_pwr_pd_owed``
     - Per-bank refresh at REF.LIMIT 1 with PD_IDLE 65 and idle gaps of two REFIPB intervals. The rank must
       enter power-down, leave it on idle at least once with a refresh as its next command, and owe no more
       than REF.LIMIT
   * - ``top_pwr_sre_prea``, ``top_pwr_sre_prea_1r``
     - Per-bank refresh at REF.LIMIT 4 with rows left open in eight banks of each rank, then idle: two
       ranks with SR_IDLE 159, and one rank with PD_IDLE 65 and SR_IDLE 422. Every rank must enter
       self-refresh, and each PREA must be followed by the SRE of its rank, with only further PREA and
       REFPB commands between
   * - ``top_sr_idle_2r_pb``
     - Two ranks with per-bank refresh, REF.LIMIT 3, SR_IDLE 1,154 and open pages. Random traffic runs on
       both ranks, then four ports keep rank 0 busy while rank 1 goes through six rounds of short bursts and
       idle. The gaps between the bursts of a round stay below SR_IDLE, so rank 1 pulls refreshes in before
       it goes idle with rows open. Rank 1 must enter self-refresh in every round and rank 0 never, the owed
       count must stay within REF.LIMIT, and at least one PREA must close open banks ahead of an SRE, with
       only further PREA and REFPB commands between. The scheduler checker thus sees the PREA of one rank's
       self-refresh entry while the other rank requests none
   * - ``top_rt_due_class``
     - Port 7 is real-time with a deadline of 100 cycles, AGE is 1024, and six ports keep the write queue
       above WR_HI with row hits in banks 4 to 15. A read of port 7 falls due on an open row of bank 0, and
       the port is written best-effort before the RD. The read must no longer be due, take its RD more than
       512 cycles after it fell due, and end within the aging bound S computed from AGE as read back. The
       case reads the due, ready and hit flags of the read queue
   * - ``top_ecc_smoke``, ``top_ecc_err_resp``
     - ``top_smoke`` and ``top_err_resp`` with ECC on, the data limit at the start of the ECC region
   * - ``top_ecc_rand``, ``top_ecc_rand_words``, ``top_ecc_write_sat``
     - ECC on: the random traffic of ``top_rand_all`` on all eight ports, the same with every write covering
       whole 64-bit words, and full-line writes from all eight ports without pause, read back. ECC-region
       reads and writes must reach the device, and after a flush every stored check byte of the checked
       regions must match its data. In the first two cases every port is best-effort, and
       the first R beat of every read is checked against the best-effort worst wait of the interface
       specification, computed from AGE and ECC_CTRL.DRAIN_AFTER as read back, with the additions for
       older accesses of the port and for RREADY low. The worst wait is printed beside its bound
   * - ``top_ecc_wr_stall``
     - ECC on, every port best-effort, WR_HI 20: ports 0, 1, 6 and 7 read eight lines each, ports 3 to 5
       write 16 lines each in address order, and port 2 sends pairs of writes to one line, the second a
       sub-word write with another ID, so that it is held at insert behind the first. Every write of ports 3
       to 5 must get B within its bound from the AW handshake: the four data beats, 3 cycles of split,
       arbiter and insert, two grants to every other port (a class turn and an aged turn), one to each of
       the 16 ECC write-backs and to the
       park register, 2 cycles of response, and the first WR of write mode (B0 and an ECC lookup of 4).
       The worst write wait of every port is printed
   * - ``top_ecc_lookup_cap``
     - ECC on, every port best-effort: ports 0 to 3 read a line and then write a word of it, each line in an
       ECC line of its own, ports 4 and 5 write full lines and read them back twice so that the writes are
       locked by forwards, and ports 6 and 7 read lines spread over many ECC lines. Every read is checked
       against the best-effort worst wait, and every response must arrive. The case also fills the cap of
       eight writes while a sub-word write waits (``c_lookup_cap_subword``)
   * - ``top_ecc_cap_subword``
     - ECC on, every port best-effort: six ports stream 256 B row-hit reads of one ECC line each, so the
       read queue always holds ready row hits, port 4 writes eight full lines in another row of the same
       banks and, before any of them issues, port 5 writes 4 bytes of a line in a bank of its own and
       reads the line after its B. The eight writes hold the cap of eight writes while the sub-word write
       waits for its line (``c_lookup_cap_subword``). The B of the sub-word write, from its AW, and the
       read, from its AR to its last beat, must each come within S + F: the aging bound of section "Aging
       and outstanding reads" and one ECC fill of the worst-wait table of section "Waiting for a line",
       computed from AGE and ECC_CTRL.DRAIN_AFTER as read back. The specification states no term of its
       own for a write kept back by the cap, so the case counts the writes that hold it as older aged
       entries, which S covers. The case fails as soon as either wait passes its bound, and the streams
       run until the read completes or its bound has passed. The read must return the written bytes, and
       the first beat of every other read must meet the best-effort worst wait. The case prints the cycles
       of the WR commands and both waits. M124 (no write ages) keeps the eight writes until the streams
       stop, and the case fails on the read's bound
   * - ``top_ecc_hold_overtake``
     - ECC on: port 1 (low-latency) writes 4 bytes of a line, and port 2 (best-effort) then writes the
       line (a full line or 8 bytes) and is held. After 100 cycles without a B for port 2, port 1 writes the
       line 48 more times (full lines and words) while ports 3 to 7 read other lines. None of port 1's later
       writes may get its B before port 2's, which reached the insert first, four rounds on four lines.
       Port 2's worst wait from AW to B is printed
   * - ``top_ecc_en_drain_on``, ``top_ecc_en_drain_off``
     - Every port queues eight writes (a third of them sub-word) and eight reads in 64 rows of two banks,
       CTRL.QUIESCE is set, and while STATUS shows accesses queued a CFG write flips ECC_EN (off to on, and
       on to off). The write must get PSLVERR and leave CFG as it was, a write of the present value must be
       taken, the drain must end with both queues empty, and every access must complete with its data. In
       a later quiesce with nothing queued, setting ECC_EN must still be refused, while clearing it after a
       flush must be taken (retried on PSLVERR), and the lines are then read back with ECC off. The case
       ends early when the first write is taken
   * - ``top_ecc_partial_read_wait``
     - ECC on: sub-word writes and full reads of one line from six ports at once, so that writes arrive
       while reads of the line wait, each line within 8,000 cycles (design review row 1)
   * - ``top_ecc_sbe_data``, ``top_ecc_sbe_check``, ``top_ecc_sbe_data_bl16``
     - A single-bit error placed in a stored data word or in its stored check byte is corrected, returned
       with OKAY, counted once per read, and ERR_ADDR, ERR_INFO (syndrome, type, source, port, overflow),
       INT_STATUS and irq show it. The third case uses BL16 and the continuous map
   * - ``top_err_info_w1c``
     - ECC on: one corrected error, then two, are logged. A write of 1 to ERR_INFO.VALID is followed at once
       by two reads of ERR_INFO, which must show VALID and OVERFLOW at 0. The next error must be logged again
       without OVERFLOW, and INT_STATUS.ECC_CE must read 0 in the transfer after its own clear
   * - ``top_cnt_ecc_words``
     - ECC on: single-bit errors in word 1, 3, 5, 7 or 0 of a 64 B line, double-bit errors in word 1, 7 or
       2, single-bit and double-bit errors in both words of one beat, and single-bit errors in four words,
       each line read once. CNT_ECC_CE and CNT_ECC_UE, like ERR_CE_COUNT and ERR_UE_COUNT, must grow by the
       number of failing words
   * - ``top_ecc_dbe_fill_shared``
     - A double-bit error in one check byte of an ECC line that nine reads share through one fill: the two
       reads of the affected word get SLVERR on its beat, the others OKAY, and the log counts two
       uncorrectable errors
   * - ``top_ecc_dbe_poison``, ``top_ecc_poison_forward``
     - A double-bit data error read with SLVERR, then a sub-word write of the word, reads of it (forwarded
       from the queue in the second case, design review row 8) and from the device after eviction get
       SLVERR, and a full-word write clears it
   * - ``top_ecc_evict_write``, ``top_ecc_writeback_redirty``
     - Writes to ECC lines while they are evicted, and the ``ecc_writeback_redirty`` counterexample: every
       stored check byte must match its stored data after a flush
   * - ``top_ecc_reserve_rmw``
     - The ``ecc_reserve_rmw`` counterexample: two byte writes to one line with its ECC line uncached, then
       a third sub-word write held at insert behind them, and nothing logged
   * - ``top_ecc_rmw_dbe``, ``top_ecc_rmw_dbe_bl16``
     - A double-bit error met first by the RMW fills of two sub-word writes to one line: B OKAY for both,
       the fills logged with source RMW (once for each fill whose access holds the word), the word stored
       with its computed check byte XOR 0x7F, SLVERR on every later read of it (behind a further sub-word
       write, and from the device after a flush), the other merged word intact, and a full-word write that
       clears it. A single-bit error in an RMW fill is corrected into the merged line and logged once with
       source RMW. The second case uses BL16 and the continuous map
   * - ``top_ecc_word_valid``, ``top_ecc_evict_rt``, ``top_ecc_rt_reserve``, ``top_ecc_rd_then_wr``
     - Design review rows 2, 6, 11 and 15: a word write to an uncached ECC line, then reads of other words,
       eviction and re-read (also on the XOR map with 8 banks, ``top_ecc_word_valid_xor``); a real-time
       read of a line whose dirty ECC line is being evicted; 200 real-time reads while seven ports saturate,
       each within the design document's bound with one ECC fill and one write-back added for each of the
       two outstanding reads and one precharge-activate for the further read (deadline 400); reads with same-line writes right behind them, at each timing set
   * - ``top_ecc_scrub``, ``top_ecc_init``
     - The scrubber corrects a single-bit error in a line no port reads, leaves a double-bit error stored and
       logs both; init mode makes every line of its range read as zero without errors
   * - ``top_ecc_lat_idle``, ``top_ecc_util_seq``, ``top_ecc_util_rand``
     - The three target measurements with ECC on. Their figures are reported and not held to the ECC-off
       targets (design review row 14)
   * - ``top_cnt_rand``, ``top_cnt_rand_2r_pb``, ``top_cnt_rand_ecc``
     - Random traffic on all eight ports, one rank and two ranks with per-bank refresh, and one rank with
       ECC on. In ``top_cnt_rand_ecc`` every port is low-latency and every read is checked against the
       low-latency worst wait as in ``top_ecc_rand``. The counters are
       cleared under FREEZE, run over two windows that open and close in mid-traffic and are read frozen.
       CNT_TOTAL must equal the window cycles given by the CNT_CTRL access phases, the seven categories must
       sum to it, CNT_RD_DATA and CNT_WR_DATA must equal the busy cycles of the RD and WR or MWR commands
       seen at the PHY in the window and the data beats RDLAT or WDLAT later, and the event counters must
       equal the commands seen. The refresh and turnaround causes must fit inside the refresh and turnaround
       windows of the commands seen. A frozen set must read the same 200 cycles later, CNT_TOTAL_LO must grow by
       the cycles between two running reads, and CLEAR must zero every counter but keep CNT_RT_BOUND.
       Every counter case also checks where the idle cycles went. An idle cycle inside a frequency switch
       counts as refresh. One inside a refresh window (REFAB or REFPB to the end of its RFC, SRE to the end of
       XSR after its SRX) counts as refresh or no request. A cycle with every rank in power-down counts as no
       request, except the last 12 + XP cycles before an exit, in which an access may already be queued. A
       cycle from an ACT to the next command to its bank never counts as no request, and outside refresh
       windows and switches it counts as turnaround, bank conflict or command bus. The monitor takes every
       window and latency from the timing set in force, which changes in the cycle the frequency acknowledge
       rises. A switch runs from the cycle after the access phase of its FREQ_START write to the end of XSR
       after the last SRX, and the checks allow 4 cycles at each end
   * - ``top_cnt_power``, ``top_cnt_power_2r``
     - Bursts of random traffic on one to three ports, separated by idle gaps of 44 to 144 cycles and of 600
       to 1,000 cycles with PWR.PD_IDLE at 24 and PWR.SR_IDLE at 400, on one rank and on two. The bursts run
       at set 0, then at set 2 after a switch under traffic on all eight ports, then at set 1 after a second
       switch under traffic. The counters are frozen and checked a few cycles after the first FREQ_START, so
       one window ends inside the switch, and the frozen set must read the same 200 cycles later. The
       windows must hold a PDE, PDX, SRE and SRX of every rank and a frequency acknowledge, and every
       category must be above zero. Two windows of their own follow. In the first, a switch to set 0
       without traffic and the idle time after it, the refresh cause must equal the switch cycles within the
       4-cycle allowance and every other cycle must count as no request, power-down and self-refresh
       included. In the second, one read wakes rank 0 from self-refresh, and the refresh cause must lie
       between XSR and the cycles from its AR to the end of XSR (to its RLAST with two ranks, because the
       other rank's self-refresh also counts). Rank 0 must then enter power-down within PD_IDLE + RC + 20
       cycles of that read's RLAST. If it does not, self-refresh is turned off and another read wakes it, so
       that it can reach power-down. In the third window a read wakes it from power-down. Its wait must
       count as command bus or bank conflict, and as refresh only inside refresh windows, or as refresh alone
       while rank 1 stays in self-refresh
   * - ``top_cnt_idle_*``
     - One directed pattern per idle cause on the continuous map, each checked as above and printed, and
       the cause must be the largest of the five and hold at least a quarter of the cycles: reads of one open row with REFI at 400 cycles (refresh),
       reads held across a quiesce (refresh while not running), reads of one row and single writes to the
       same row with SCHED.WR_HI at 1 (turnaround), reads that each open another row of one bank (bank
       conflict), 32 B reads of one open row paced by CCDL (command bus) and no traffic (no request)
   * - ``top_cnt_waste_64``, ``top_cnt_waste_32``
     - Narrow, unaligned, wrapping and masked random traffic at 64 B and 32 B bursts. The masked write bytes
       must equal the mask bits of the write beats seen at the PHY, and the read bytes that reach no port
       must equal the testbench's count from the AR of each burst, and the other size's counters stay zero.
       The count takes the first beat of an unaligned burst from its start address, as AXI does
   * - ``top_cnt_rt``
     - Ports 0, 3 and 6 are real-time with bounds of 60, 240 and 420 cycles and read 64 B lines under random
       traffic on the other ports. CNT_RT_LAT and CNT_RT_LATE of every port must equal the testbench's worst
       AR-to-RLAST latency and its count of bursts past the bound, and read zero on the other ports

.. list-table:: Unit tests
   :header-rows: 1
   :widths: 22 78

   * - Case
     - What it checks
   * - ``unit_axi``
     - ard_axi against a split model and a shadow memory: all burst kinds on eight ports, errors, merges,
       forwards, buffer quotas and pools, reset and admission control. A directed case holds the data of an
       ID 1 read and expects a later ID 2 read (two accesses) and an ID 3 read to finish first, with a second
       ID 1 read after the first, and an error burst to pass a held read. Another holds an ID 1 read while 40
       single-line reads of eight other IDs finish, more than the burst slots and line positions of the port,
       and expects the held read to finish last. Read-modify-write fill beats enter
       the write buffer during random traffic with merges and W beats, at 64 B and 32 B. Every burst's read
       latency and wasted read bytes are checked against the testbench's own count from the port pins
   * - ``unit_txq``
     - ard_txq against a version-numbered reference of the ordering rules: merge, forward and pick on one entry
       at every cycle offset, the youngest-merge case, full queues, the hold rule, random traffic
   * - ``unit_txq_stall``
     - ECC on: a sub-word write held at insert behind an earlier write of its line, which a read of the
       line holds back. The held write must name the write it waits for, a write to another line must
       enter meanwhile, the write queue must never report itself empty while the write is held, and the
       held write must enter only after the earlier write's WR. The full ``unit_txq`` run leaves this
       case out
   * - ``unit_txq_lookwait``
     - ECC on: a write becomes the waiting lookup and is locked by a long forward copy, while reads of
       eight other lines are refused and sub-word writes of those lines follow. The cap of eight writes
       must not fill while the waiting write has no lookup in flight, and the queues must drain once the
       copy ends. The full ``unit_txq`` run includes this case
   * - ``unit_schbnk``
     - ard_sch with ard_bnk against a timing checker written from the specification: direction rules, rank
       groups, due real-time reads, page policies, refresh, random mixes in every organization. The
       bench's queue model passes the priority of an inheriting write (``sch_wq_due``) to the older read
       of its line that the write waits for, as the queue does, and that read is due once its check bytes
       are valid. Every row
       command is checked against the urgent refresh and the due reads of its bank, and directed cases
       make a refresh urgent, or a read or fill due, in the issue cycle of a chosen ACT or PRE, make a
       refresh urgent just after a due read's ACT, and offer a ready miss against hits that are not ready.
       Aged phases keep a write stream above the low watermark while reads age, keep reads streaming while
       writes age below the high watermark, age both at once, and chain 32 reads of one bank at 200 MHz,
       and check each entry against the aging bound of the interface specification. Phase ban_others lets a
       due miss become ready, takes its ready flag away, queues aged misses of its bank and expects the ACT
       of a read to another bank of the same group of eight within the 4 cycles of the pick pipeline. Phase
       due_ban locks a due read's blocking write for 200 cycles and expects the aged misses of its bank to
       read meanwhile, and the due read within B0 of the unlock. Phase due_blocked_hold queues a write hit
       that inherits but waits for an older read, which waits for a due fill in another row of the bank,
       beside two due misses, and expects every entry to issue. Phase due_hold_lock locks an inheriting
       write hit for 3 cycles in every 6 beside due misses of its bank and fails if its row closes before
       its WR. Phase rt_wb queues a real-time ECC write-back beside a stream of due read hits under a write
       drain and expects its WR within the pick, the commands already chosen, RTW and one
       precharge-activate. Phase rt_wb_ref queues a real-time ECC write-back on rank 1 while rank 1's
       refresh is at its limit (REF.LIMIT 1), then 12 writes of rank 0, and fails unless all 12 issue
       within RFCAB of their insert, because the write-back bars no write while a refresh holds or
       occupies its bank. The bench's own row check counts such a write-back as due only outside the
       hold and for RFC after the refresh. Phase aged_flood keeps 12 reads of row 10 queued, all in
       bank 0 or spread over banks 0 to 2, with AGE 16 cycles and an age field in steps of 4 cycles, so
       that bank 0 always holds aged ready hits, and queues one read of row 20 of bank 0. It runs at the
       575 MHz and the 200 MHz sets, each without refresh and with an all-bank refresh at its limit just
       before the miss ages. It fails unless row 10 closes within E of the miss's aging, and the miss's
       ACT and RD come within (n + 1) x E + 12 x max(B, CCDL) + B0 of its aging, where n counts the
       entries of bank 0 ahead of it, plus RFCAB for every refresh past the first (past none for the
       close). All eight runs failed on the scheduler before the owner lock and the aged-miss column
       hold. Phase
       due_col_hold queues 16 hits that are not due to an open row and then a due miss of the same bank,
       and fails if any of those hits takes an RD later than 4 cycles after the read falls due and before
       its PRE. Phase due_hold_rank does the same with two ranks and a rank group of 64, with hits of the
       other rank queued, and expects an RD of the other rank within 4 cycles, one burst and RKRD. Phase
       first_group resets with two ranks and a rank group of 6, queues 16 reads of one row of rank 0 and,
       6 cycles later, 16 of one row of rank 1, and fails unless exactly 6 RDs of rank 0 come before the
       first RD of rank 1, as the rank-group field of the interface specification sets for every group,
       the first after reset included. The checker
       treats an auto-precharge as the bank's precharge, so the next ACT or refresh of the bank waits RPPB
       after the latest of ACT + RAS, the command's own RD-to-PRE or WR-to-PRE distance and that of every
       earlier RD, WR or MWR of the same row. It caps every minimum distance, sums included, at 1,024
       cycles, as the timing-set limit of the interface specification states. Phase wr_recovery issues a
       RD with auto-precharge 17 cycles after a WR or MWR of its row, with BL32 and BL16, and fails unless
       the ACT of a queued miss lands on the bound that the earlier write sets. Phase dist_limit drives,
       through the scheduler, a WR-to-PRE with WR 1100 and, with WR 1003, RAS 1000 and RPPB 100, a WR with
       auto-precharge, a RD with auto-precharge after a WR and one after an ACT, and fails unless a
       command lands on a capped bound. Phase ap_limit drives the bank unit alone with two timing sets past
       the limit and expects the next ACT no earlier than each distance, capped at 1,024 cycles. Phase util
       measures sequential reads, the random 2:1 mix and four read streams in their own rows of the same
       banks, four reads of each queued, so that every read needs its own PRE and ACT, with all-bank
       refresh and a target of 85%, once on one rank and once with the streams split across two. In the
       stream traffic it also fails when more than 1 row offer per 100
       reads repeats a PRE or ACT issued for its rank in one of the two cycles before. The random phases
       point each write at the older unissued write of its line, as the queue does. The offer checker
       (``dv/sva/ard_sch_offer_sva.sv``), bound into each row sub-controller here and at the top level,
       takes an ACT's issue from its bank opening and fails when ``row_taken`` disagrees with it, when an
       issued PRE or ACT is offered again two cycles later, when a command of the lowest class is offered
       again in either of the next two cycles, or when stage two drops a due, aged or low-latency winner
       whose own command did not issue in the previous cycle. Its cover points mark another entry's command
       offered two cycles after an issue (``c_freed_cycle_used``) and a drop of the best group winner in a
       cycle that still offers a command (``c_top_dropped_go``)
   * - ``unit_map``
     - Every map, organization, burst size, rank count and row width against a table-driven decode, with
       round trip and range checks
   * - ``unit_qos``
     - Arbiter priority and fairness, regulator rates, outstanding limits, credits and due and aged timing
       against a cycle model. A bucket phase offers a read and a write of one port every cycle and checks
       that the level never falls below zero and that the grants stay within the stated tolerance. Every
       allocation cycle is checked, and a phase allocates a read entry whose real-time read was due and
       aged, and a write entry past the age limit, again: in the allocation cycle neither entry shows an
       earlier occupant's view or flags
   * - ``unit_qos_hold``
     - The held-write phases of ``unit_qos`` alone: a port write moved to its hold while other ports'
       writes go on and the awaited write is drained as aged, its return with its fields after the awaited
       WR, a write of the line in the cycle of that WR, a chain of three ports' writes of one line entering
       in arrival order, and a held scrub write in the internal hold while port writes go on
   * - ``unit_ref``, ``unit_seq``, ``unit_phy``
     - Refresh credits, postponement, pull-in, rotation and the flag of a near interval end; initialization
       and quiesce, a repeated initialization against a refresh model (RFCAB and XSR of set 0 before the
       table, the owed count through long tables, and after a switch to a set with a shorter RFCAB every
       command from the rise of ``phy_init_start`` the longest distance of set 0 after every earlier one,
       with each of eight rules the longest in turn and a PHY that answers at once or after the guard, the
       drain released around the end of an interval shorter than the guard, and an insert that lands after
       INIT_START), and acknowledges around the end of the frequency time-out seen through the PHY's
       handshake registers; slot packing, read alignment and PHY faults
   * - ``unit_dp``
     - Write fetch timing with ECC off and on: every write source, word-whole masks, check bytes and poison
       against a reference encoder, cancelled scrub write-backs; read decode against injected single-bit,
       double-bit and poison errors, SLVERR per beat, log events, fill and scrub routing, the RMW merge
       under the inverted mask with random write-port stalls
   * - ``unit_ecc``, ``unit_csr``, ``unit_csr_header``
     - Every single-bit and a sweep of double-bit errors and poison, every single-bit error of poisoned
       words against a reference decoder; the error log and its counters against
       a model, scrubber walk, interval, write-back and stale drop, memory initialization; every register,
       the ECC registers and interrupts, irq one cycle after a write to either interrupt register, log and
       count clears read by the transfer that follows at once, every counter against a cycle model of the
       counter rules over random taps in three windows, ECC word counts of beats with an upper-word and a
       two-word error, the categories' sum, clear and a category wrap; the refusal of CFG and
       ECC_BASE writes outside a stop, of set-up changes after initialization and of an ECC_EN clear
       within 8 cycles of traffic, at every gap from 2 to 11 cycles; the C header against the register map
   * - ``unit_ecc_cache``
     - ard_ecc against an independent model of the ECC cache: hits, misses, per-byte valid and dirty bits,
       fills that write only invalid bytes, pins, write-backs that clear dirty bits at the copy, re-dirtied
       lines kept at the write-back's WR, flush, fills with errors, random traffic, and every written check
       byte in the DRAM copy after a flush, with BL32 and BL16. The model counts taken lines after every
       cycle and fails when more than 12 are taken, plus one for each line still taken since a write
       flagged real-time took it. Some random writes carry the real-time flag. Such a write must be granted
       at the limit wherever a real-time read would be. Where the specification leaves a choice open, it
       takes the design's answer if it is legal: the victim of a miss (any idle line that is invalid or clean),
       which idle dirty line a refused request writes back (its mask must be the line's dirty bytes at a
       refusal), and a grant or refusal in a cycle where the count reaches or leaves 12 (a write-back's WR
       can free its line at T or at T+1, and a line freed in the request cycle may still be counted)
   * - ``unit_ecc_cache`` (taken limit)
     - Directed at BL32: twelve lines made dirty by writes, then a real-time read of a new line, which must
       be granted at its first lookup with no write-back. A write that hits the line this read still pins, and
       later a write that hits a clean idle line that only a finished real-time read used, must be refused
       and then granted after a write-back's WR. A best-effort read miss must be refused, start a write-back
       and be granted after its WR. With eight lines taken, a write that hits a real-time read's line is
       granted at once and the count rises to nine. With twelve lines taken and two more filled by real-time
       reads, a write flagged real-time that hits the first must be granted at its first lookup with no
       write-back, and 13 lines are then taken. A plain write hit on that line is then granted at once,
       because the line is taken. A plain write hit on the second line must be refused and then granted
       after a write-back's WR. A write-heavy random phase over 40 ECC lines must reach 12 taken lines,
       refuse requests there and grant real-time reads and writes flagged real-time there. While 12 lines are
       taken and requests are refused, an idle dirty line and a free write-back buffer must not wait 64
       cycles for a write-back
   * - ``unit_lib_ram``, ``unit_lib_ram_tiles``
     - The RAM wrapper's behavioral and tiled versions, and the synchronizers

Gate-level run
--------------

``make gate`` runs ``top_smoke`` and ``top_ecc_smoke`` on the synthesized netlist of ``ard_ddrc`` in place
of the RTL. It takes the netlist of ``make synth`` and synthesizes again when a file under ``rtl/`` or
``syn/`` is newer. The platform's standard-cell models run without their timing, and the register-file
macros run from the model in ``dv/unit/lib``. No flop and no macro word is given a start value, so each
stays unknown until reset or a write sets it. The bound checkers of ``dv/sva`` reach into RTL internals, so
the netlist build (``dv/tb/gate.f``) leaves them out. The tests that read internal signals
(``top_id_slot_free``, ``top_cov_ecc_fill_fault``, ``top_pwr_entry_race`` and ``top_rt_due_class``) fail
at once in that build.

With ``+x_check`` the testbench fails when a control output of ``ard_ddrc`` is X or Z 16 cycles after
reset is released (``+x_check_cycles=N`` changes the count). The outputs checked are AWREADY, WREADY,
BVALID, ARREADY and RVALID of every port, PREADY, PSLVERR, the interrupt, the valid bit of both command
slots, the write-data valid, the initialization start and the frequency-change request. RLAST, the data
and the command fields are read only with their valid bits and are not checked. ``top_smoke`` and
``top_ecc_smoke`` pass ``+x_check`` in the regression too, so the check also runs on the RTL.

Cover points
------------

The cover points are ``cover property`` statements in checkers that ``dv/sva/ard_ddrc_cover.sv`` binds to
``ard_ddrc`` and to the units whose state they read (``ard_qos``, ``ard_qos_bucket``, ``ard_seq``,
``ard_csr_cnt``, ``ard_ecc_cache``, ``ard_ecc_cache_look`` and ``ard_txq_ecc``). Only the top-level testbench reads that file,
so every point must be hit by a top-level case. ``c_ecc_taken_refusal`` is declared by the ECC cache testbench,
because it needs that testbench's count of taken lines. ``make coverage`` fails when any point is never hit
over the whole regression and names it.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Name
   * - Each command code that the controller issues: ACT, RD, WR, MWR, PRE, PREA, REFAB, REFPB, MRW, MRR
     - ``c_cmd_*``
   * - PDE, PDX, SRE and SRX on rank 0 and on rank 1
     - ``c_pde_rank0`` to ``c_srx_rank1``
   * - A column command in slot 0 and a row command in slot 1 in one cycle
     - ``c_two_slots``
   * - Read and write beats at the PHY boundary in one cycle
     - ``c_rd_wr_same_cycle``
   * - A command to rank 1
     - ``c_rank1``
   * - A read forwarded from a queued write, a merge copy and a merge by adoption
     - ``c_forward``, ``c_merge_copy``, ``c_merge_adopt``
   * - A write held at insert, and a read waiting for a write
     - ``c_write_held``, ``c_read_waits_write``
   * - A refresh at the postponement limit
     - ``c_ref_urgent``
   * - A PHY fault, and SLVERR and DECERR read responses
     - ``c_phy_fault``, ``c_r_slverr``, ``c_r_decerr``
   * - A request presented while the block is in reset
     - ``c_request_in_reset``
   * - A due real-time read, a due internal fill, a late real-time read, and a late one that is not due
       because it waits for its check bytes
     - ``c_due_rt``, ``c_due_internal``, ``c_late_rt``, ``c_late_rt_waiting``
   * - An aged read of each class, and an aged write
     - ``c_aged_be``, ``c_aged_ll``, ``c_aged_rt``, ``c_aged_write``
   * - A request in the park register of the read and of the write insert path
     - ``c_park_read``, ``c_park_write``
   * - A port read held at its outstanding-read limit, and a regulated port whose bucket runs empty
     - ``c_max_rd_limit``, ``c_bucket_empty``
   * - Each state of the frequency switch: drain, hold, PREA, SRE, PHY handshake, set load, SRX, exit
     - ``c_switch_*``
   * - A switch refused while busy, refused for set 3, and ended by the handshake time-out
     - ``c_freq_err_busy``, ``c_freq_err_set``, ``c_freq_err_timeout``
   * - A counted cycle of each of the seven counter categories
     - ``c_count_*``
   * - ECC cache lookups: a read hit that is ready, a read hit that requests the fill, a write hit, and a
       read or write miss that allocates an invalid or a clean line
     - ``c_cache_read_hit_*``, ``c_cache_write_hit``, ``c_cache_*_alloc_*``
   * - ECC cache refusals: a miss with only a dirty victim, a general request that would take a 13th line,
       and such a refusal that starts a write-back
     - ``c_cache_dirty_victim``, ``c_cache_limit_refused``, ``c_cache_limit_write_back``
   * - A write that inherits a late read's priority, and one granted with 12 or more lines taken
     - ``c_cache_inherit``, ``c_cache_inherit_past_limit``
   * - The flush: a write-back, a dropped clean line, and a request refused in a flush slot
     - ``c_cache_flush_*``
   * - ECC cache events at issue and in the data path: RD issue, write check bytes, the last one that unpins,
       a fill beat, a fill requested again after a faulty beat, a write-back WR that frees its line and one
       that keeps it
     - ``c_cache_rd_issue``, ``c_cache_write_*``, ``c_cache_fill_*``, ``c_cache_write_back_*``
   * - An ECC cache request refused while 12 lines are taken (ECC cache testbench)
     - ``c_ecc_taken_refusal``
   * - The cap of eight writes full while a sub-word write, which has its RMW fill queued, waits to ask
       for its ECC line
     - ``c_lookup_cap_subword``

Only real-time ports have a deadline, so due and late points exist for the real-time class alone. The unit
testbenches cover the finer cases, such as merge, forward and pick on one entry in every cycle order
(``unit_txq``), the three reasons to enter write mode and the aged turns (``unit_schbnk``, with the cover
points ``c_aged_leave``, ``c_aged_enter`` ``c_turn_keep_read`` and ``c_turn_keep_write``).

Coverage
--------

``make test`` builds the Verilator leg with line and user coverage and keeps one data file per passing
case. Lines and branches of the testbenches carry no counter (``dv/coverage/testbench_off.vlt``), while
their cover points are kept. The model of the top-level testbench and of the queue, scheduler and ECC
cache unit testbenches is compiled at -O1, except the sources of the test sequences, which run once per case and are
compiled at -O0 because they hold most of the generated code. Each generated source is compiled as a file
of its own, so that no model code is compiled at -O0 with the sequences. The other unit testbenches are
compiled at -O0, because their runs are short. ``make coverage`` merges
those files and reports lines and branches per RTL file and unit. When the last ``make test`` ran only part
of the list, or the sources or the list changed since, it runs the Verilator leg again itself. It fails
when the total is under 90% for lines or for branches, when a Verilator case fails outside the known issues
or gives no data, when an RTL file is in no bench, or when a cover point is never hit. A known-issue case
that fails adds no data. Exclusions are listed in ``dv/coverage/exclusions.txt``, each with its reason. An
exclusion names its lines by their text rather than by number, so it follows them when the file changes, and
the report fails when that text matches no place in the file or more than one. A source line counts as
covered when any coverage point on it was hit. Branches are if and else arms, case items and ``?:`` arms.
Continuous assignments without ``?:`` carry no coverage point in Verilator, so files made only of them (the
ECC codec, and wiring-only modules) report no points.


Formal proofs
-------------

``make formal`` runs SymbiYosys on harnesses in ``dv/formal``. Each property is an immediate or
one-expression clocked assertion in the harness, and the same property is written as concurrent SVA in a
checker next to it, which the unit testbench also runs.

.. list-table::
   :header-rows: 1

   * - Unit
     - Property
     - Size
     - Mode and depth
   * - ard_ref
     - The credit equals the owed count, counted from each start point and stopped from SRE to SRX; it
       stays within the limit (1 with a limit of 0) while refresh is not held for a frequency switch, and
       never falls below minus the limit; a rank enters
       self-refresh owing at most one refresh; power-state entry is requested only with nothing owed;
       urgent exactly at the limit; a request while owed and none while refresh is held or the rank is down
     - one rank, REFI and REFIPB 12 to 16 cycles, PD_IDLE and SR_IDLE 1 to 4 cycles, the refresh hold and
       restart of a frequency switch
     - proof, unbounded
   * - ard_bnk
     - No command violates RCD, RP (also after auto-precharge), RAS, RC, RRD, FAW, CCD, CCDMW, WTR, RTW, WR,
       RTP, RFC, PBR2PBR, SR, XSR or XP; bank state, slot use and power states, with the sequencer's PREA,
       SRE and SRX included
     - one rank, banks 0 to 3, two free timing sets with every field from 0 to 7 cycles (WDLAT 4 to 7),
       and a swap of the active set in self-refresh
     - proof by induction, depth 5
   * - ard_txq
     - Hazard order on one line: no read ready while an older write is unissued, no write ready while an older
       read waits, writes in order
     - at most 4 entries per queue on 2 lines
     - proof by induction, length 2 (base case to depth 10)
   * - ard_sch with ard_bnk
     - A due real-time read that is ready with its row open is issued within 16 cycles, with one real-time
       read due at a time
     - 2 read and 2 write entries, no refresh
     - bounded, depth 28
   * - ard_sch with ard_bnk, real-time bound
     - Every due real-time read issues its RD within the bound below; no refresh that is not urgent is
       chosen while a read in a bank it covers has been due for 3 cycles; on a settled controller a
       refresh requested for a rank with no queued access is offered within 4 cycles, and a ready due
       read gets a command within 6 cycles when no refresh is requested; no PRE chosen for an entry
       reaches the slot in the two cycles after an ACT to its bank
     - one rank, banks 0 to 3, 4 read and 4 write entries of every class, two reads due at a time, reads
       that wait for a queued write of their line, open, closed and idle-timer page policies, all-bank or
       per-bank refresh within a postponement limit of 0 to 2
     - bounded, depth 28 (job ``rt_bmc``, in ``make formal``, bound only, short timing set, BL16), depth 35
       (job ``rt_deep``, in ``make formal``, fails at step 28, a known issue); the refresh and service rules
       bounded at depth 16 (job ``rt_ref``, in ``make formal``)

The timer proof takes two free timing sets that stay fixed for the whole trace. Every field that the bank
unit reads is cut to 0 to 7 cycles to keep the proof short, so it says nothing about large values (phase
ap_limit of ``unit_schbnk`` tests the limit of 1,024 cycles). A model of the sequencer takes the slots from
an awake rank, issues PREA and SRE once ``bnk_quiet`` is set, may swap the active set while the rank is in self-refresh,
and issues SRX no earlier than SR of the new set after the swap. The checker forgets a rank's bank history
at SRE, because every bank is closed and the device refreshes itself, so only SR and XSR bind across
self-refresh. Mode-register commands of the sequencer are passed and not timed, because the sequencer keeps
their gaps itself. The induction uses the bitwuzla solver, because yices had not finished it after 10
minutes of wall time on a loaded machine.

The refresh proof runs with both power states enabled. Its checker keeps its own owed count from the start
points of the specification and compares the unit's credit with it. The harness serves an urgent refresh, a
refresh that the scheduler has picked and a power-state exit within 3 cycles each, and models the refresh
hold of a frequency switch, which starts with nothing owed and restarts the count once every rank is awake.
The harness holds refresh for at most 8 cycles. In the controller the sequencer's SRE and SRX do not reach
the unit, so its count runs on while the ranks are in self-refresh for the handshake and starts again from
zero at the exit, and the checker leaves the upper bound off while refresh is held.
The proof instantiates the checker with 5-bit interval counters, which hold the harness's intervals. With
two ranks and 16-bit counters it had not finished after 30 minutes of wall time on a loaded machine.

With ``FORMAL_PAR=4``, ``make formal`` ran the four jobs of ``ard_bnk`` and ``ard_ref`` in 695 s of wall
time on a shared machine with a load average of 60 to 110 on 8 cores. They used 348 s of processor time
(``fv_ref_cover`` 125 s, ``fv_bnk_prove`` 91 s, ``fv_ref_prove`` 92 s, ``fv_bnk_cover`` 40 s).

The scheduler proofs use one fixed timing set (``dv/formal/fv_timing.vh``).

The timing and refresh checkers (``dv/sva/ard_bnk_timing_sva.sv`` and ``dv/sva/ard_ref_bound_sva.sv``) are
the same modules that the proofs instantiate, and ``sva.f`` binds them into the top-level testbench, where
they check two ranks and 16 banks under the programmed sets. After a change of REF.LIMIT the refresh checker
leaves a rank's postponement and pull-in limits unchecked until its owed count is within the new limit, so the
cases with a limit below 8 program it before initialization and are checked against it for the whole run.

The hazard-order proof of ``ard_txq`` is unbounded. A bounded run cannot cover the whole life of an entry,
because the scheduler model may leave an entry unpicked, or picked and unissued, for any number of cycles.
The harness therefore adds induction helpers, which are proved together with the order rules:

- the checker's age bits order every pair of its live entries one way and form a chain,
- each entry's line in the checker is the line held in the queue,
- a read that waits names a live older write of its line, and every older write of its line is that write
  or older than it, and the same holds for a write and its predecessor,
- exactly the youngest live write of a line carries the young mark,
- a write's read mask holds every older read of its line,
- a ready or picked entry waits for nothing,
- the free pointers name free entries among the first eight, and the harness's insert counts match the
  live entries.

With these the proof closes at induction length 2 on a flattened model, with the bitwuzla solver. The base
case runs to depth 10, so that a fault in the queue ends with a counterexample (M60, M132 and M133) rather
than a failed induction step. Before the helpers, ``abc pdr`` proved one of the five assertions and left the
other four open after 30 minutes.

The real-time bound proof takes the bound of the design document (real-time read bound) from the cycle a
read becomes due to the cycle its RD issues, with the terms that fall in that span. Its jobs ``rt_bmc`` and
``rt_cover`` use a short timing set of their own, defined in the harness, with every timer at 1 to 3 cycles
(RCD 1, RPPB 1, RAS 1, FAW 1, CCDL 2, WTRL 1, WR 1, RFCAB 3, RFCPB 2, WDLAT 1), and run with BL16 (B = 2).
The harness computes the terms from these values and asserts that the checker adds up the same ones.

.. list-table:: Bound in the harness, short set, BL16 (cycles)
   :header-rows: 1

   * - Term
     - Formula
     - Cycles
   * - Pick pipeline and slot
     - 4
     - 4
   * - Column commands in the pipeline
     - 2 x max(B, CCDL)
     - 4
   * - One refresh
     - RFCAB (RFCPB per bank)
     - 3 (2)
   * - One precharge-activate
     - (WDLAT + B + WR) + RPPB + FAW + RCD
     - 7
   * - One write-to-read turnaround
     - WDLAT + B + WTRL
     - 4
   * - **Total, one due read**
     -
     - **22 (21)**
   * - Each other read that is due before it issues
     - RAS + RPPB
     - 2
   * - A write that the read waits for
     - WDLAT + B + WTRL
     - 4

The design document now gives a further due read of the same bank one precharge-activate and that read's
own additions. The harness keeps RAS + RPPB, which is tighter. Every other read that is already due, or
falls due during the wait, adds its term, whichever its bank,
because the harness does not tell older from younger due reads. A new read can be made to wait for a
queued write, whose bank and row it then takes. The queue model marks that write as blocking a read until it
issues and holds the read not ready meanwhile. It builds no chains of writes, which the bound does not
cover. Refresh credits come from a free tick, and the credit starts anywhere within the limit, so a refresh
can be urgent from the first cycle. Ticks are at least 32 cycles apart (the longest bound plus one RFCAB
plus one), so that no wait sees a second refresh, as with a real interval that is far longer than the bound.

The bound in the harness lies between 21 cycles (per-bank refresh, no other due read and no blocking write)
and 28 cycles (all-bank refresh, a blocking write and one other due read). A read can first be due in step 4,
and it is late once its wait passes its bound. The clocked assertion reports a break one step later, so the
``rt_bmc`` job runs to depth 28, which holds the whole 21-cycle bound of a read that falls due in step 4, and
follows a read that falls due later only up to the last step. The job runs in ``make formal`` on the ``abc
bmc3`` engine over a flattened model, whose undefined bits are tied to zero as the SMT2 model reads them, and
passes. Its first run to the end failed at step 27: with the idle-timer policy and a timer of 0, the idle
close chose a PRE to a due read's bank in the cycle of the read's own ACT, before the hit summary showed the
read, and the read never issued. The idle close now leaves a bank activated in the last two cycles open, as
the entries' PRE already did, and M115 puts the old term back as a deliberate test bug for this job. The
``rt_deep`` job runs the same check to depth 35, which holds the whole 28-cycle bound of a read that falls due
in step 4. It runs in ``make formal`` on the ``abc bmc3`` engine and fails at step 28, a listed known failure.
Its first failure, at step 28 on earlier RTL, was a read due in step 5 whose PRE hits that were not due pushed out with RDs in
steps 9 to 18, and a run by hand with the bound replaced by a fixed 32 cycles at depth 44 failed at step 36,
where two due reads of one bank closed each other's row twice. The column hold of a bank with a due miss
and the check of stage two of the row pick (design document, real-time read bound) close both paths, and
assertion a_pre_after_act of the harness checks the second. The path left before the row pick's offer rule, at step 29, is an urgent
per-bank refresh whose PRE closes a row two cycles after the ACT made for a due read, before the RD passes
the pick pipeline. With the offer rule the job fails at step 28, and that trace has not been read. The short set's RAS of 1 cycle allows that, while the bound takes the RD to come inside RAS (see
the known issues).

The ``rt_cover`` job reaches two reads due at once, an urgent refresh while a read waits, an RD of a read
that waited for a write and an RD after a wait of 6 cycles, within depth 14. The ``rt_ref`` job keeps the fixed set of the other proofs.
It first found a refresh that was not urgent chosen ahead of a read due in its bank. The rank sub-controller
now holds such a refresh back at its choice, and withdraws it in the issue cycle if a read in its banks has
fallen due since. That second check alone keeps the due-read rule, so a fault in the first one (M64) changes
no command that the rule can see. It only stops the refreshes below the limit that the rank would otherwise
serve.

The job therefore has two service rules besides. A rank is settled once no command has been issued to it for
longer than the longest timer that one command starts (RFCAB, RC, a write with its auto-precharge, XSR and
the like, taken from the programmed set), and the controller is settled once no rank has had a command for as
long. A refresh requested for a settled rank with no queued access must be offered (REFAB, REFPB, PREA or PRE)
within 4 cycles. A ready due read must get some command within 6 cycles on a settled controller while no
refresh is requested. Both counts cover the pick pipeline and the registered queue summaries, and nothing
else can hold the command back on a settled rank. The job passes at depth 16. With M64 applied it fails at
step 8, on an early refresh of an idle rank that is never offered, and with M63 applied it fails at step 11,
on a due read whose bank is never activated. The clocked assertions report a failure one step after the
cycle that breaks them.

The same properties run in the simulator from ``dv/sva/ard_sch_due_sva.sv``, bound into the top level
and the ``unit_schbnk`` testbench. There the bound is computed from the programmed timing set, adds the
rank-switch term with two ranks and the blocking-write term when a write that blocks a read is queued during
the wait, and stops counting while the read waits for a write that the queue does not yet offer (its data
has not arrived or the queue locks it).

The open-row progress checker (``dv/sva/ard_sch_open_sva.sv``) and the same-line order checker
(``dv/sva/ard_txq_order_sva.sv``) are bound into the top level as well. At the top level the open-row checker
allows 512 cycles, because refreshes and other due reads are not held off there, and it restarts its count
when an entry is allocated again and when its read stops being due, as after a write of the port's class. With ECC on the order checker keys ECC fills and write-backs apart from
data lines, gives an RMW fill the line of its sub-word write, which is allocated in the same cycle, and
orders the fill ahead of that write. It also checks that every sub-word write brings its fill and that no
two unissued writes of one line are queued.

The aged row and write-back checker (``dv/sva/ard_sch_aged_sva.sv``) is bound into ``ard_sch`` at the
top level and in ``unit_schbnk``. It keeps its own owner of each open row, the entry whose own ACT opened
it, until that entry's column command issues, the entry leaves or the bank closes. A state counts once it
has held for 5 cycles, the three cycles from a summary to a row offer and two more.

.. list-table::
   :header-rows: 1

   * - Name
     - Fails when, or marks
   * - ``a_aged_owner_kept``
     - A PRE that is not urgent is offered for a bank whose owner is an aged ready hit that has not issued
   * - ``a_aged_miss_col_hold``
     - A column command goes to a bank where an aged ready miss waits with no such owner, for an entry
       that is neither due nor the owner in the three cycles of the column pick
   * - ``a_aged_miss_pre_offered``
     - Such a miss, with no due entry in its bank and no urgent refresh, gets no PRE or PREA offer for
       its bank in 68 cycles in which its PRE is allowed and no rank offers or issues a row command
       (4 cycles of pick pipeline and 64 for the longest activate window that a refused offer waits for)
   * - ``a_rt_wb_bar_free``
     - The write bar (``due_any``, the column picker's ``sch_due_rd_any``) is raised by a real-time
       write-back alone, and in the cycle before every such write-back had its bank held by an urgent
       refresh for two cycles or occupied by a refresh from its REFAB or REFPB until the bank's row timer
       allows an ACT
   * - ``a_rt_wb_aged_off``
     - The aged turns are on while a real-time write-back counts as due
   * - ``c_rt_wb_through_refresh``
     - The WR of a real-time write-back that waited while a refresh held or occupied its bank
   * - ``c_aged_owner_kept``
     - An aged ready miss whose PRE is allowed, kept out of a bank by its aged owner

Before the owner lock and the aged-miss hold, ``a_aged_miss_col_hold`` failed in phase aged_flood and in
``top_insert_age_bank_hits_refi`` (seed 1), and ``a_aged_miss_pre_offered`` in phase aged_flood with the
column assertion off. Before the write-back rule, ``a_rt_wb_bar_free`` and ``a_rt_wb_aged_off`` failed
in phase rt_wb_ref and in ``top_rt_wb_bar`` (seed 1).

Mutants
-------

``dv/mutants/mutants.tsv`` holds 114 deliberate test bugs (M02 to M147), each a one-line fault from a fixed
list of operators (comparison, logic and arithmetic operator swaps, inverted constants and removed
negations). Thirty rows were drawn once with ``shuf`` from a fixed random source over the RTL of every
unit, 15 from lines that the drawing script classes as control and 15 from the rest. Later rows are aimed at
logic that was added after that draw. For each, the script is given a short line range and draws one line
of it with ``shuf`` (``--region``), so the fault still comes from the operator list. A third draw gave one row
to each RTL file that had none (M70 to M101), again with ``--region`` over the whole file. Three files take no
operator from the list (``ard_bnk_cnt``, ``ard_ecc_enc`` and ``ard_ram_1r1w``) and have no row. A fourth
draw, the same way, gave one row to each file that had none after later splits of the read port and the
ECC cache (M139 to M146: ``ard_axi_rpick``, ``ard_axi_rport``, ``ard_axi_rring``, ``ard_axi_span``,
``ard_csr_cfg``, ``ard_ecc_cache_line``, ``ard_qos_hold`` and the top level ``ard_ddrc``), with the seed
``ardara-uncovered-files``. The same three files again took no operator.

The table only grows. Seven rows of the first draw (M01, M07, M13, M15, M21, M26 and M29) were once taken
out when their lines moved to other line numbers or files, and a second draw added M31 to M37 in their
place. Those seven faults are back, unchanged, as M106 to M112 on the lines that now hold them. M44 tied
the merge enable of the data path low, which kept the RMW flag of every port write low. The enable was
removed, so M113 puts the same fault on the line that now sets that flag (``wr_rmw`` in ``ard_qos``). M40
was drawn on a read yield of a held sub-word write, which was removed from the design with its logic, so it
has no successor. Some rows were changed after their draw: M05's line gained a term and kept its fault in
the new text, and M63 was first aimed at ``rt_bmc``, where it survived at depth 27, and was then given to
``rt_ref``. Its fault is carried on ``rt_bmc`` by M105. M114 is aimed at the withdrawal of a power-state
entry over a queued access (``top_pwr_entry_race``), M115 at the idle close of a fresh bank
(``fv_sch rt_bmc``), and M120 at the power-down exit wait that a read queued after a PDE pays
(``top_pwr_entry_race``, phase after the entry). M124 stops writes from aging, which is what frees the cap
of eight writes in ``top_ecc_cap_subword``. M116 to M118 are aimed at the auto-precharge and limit rules of
the scheduler bench's timing checker. M116 makes a RD with auto-precharge ignore the bank's running
precharge count, which phase wr_recovery catches through the recovery of the earlier write. It also
shortens ACT + RAS + RPPB by the cycle by which RC is shorter, which the older rules of the bench catch as
well. M117 lets a single distance past the limit wrap in its 10-bit load, and M118 saturates the
auto-precharge sums to 0, which phase dist_limit catches through the capped WR-to-PRE and auto-precharge
rules. The scheduler bench as it was before these two phases passed with M117 and with M118.
M147 ties the urgency input of each rank's row pick low, so that refreshes go only as early ones and the
owed count grows past the limit. In the per-bank cases with a limit of 1 and 2 the refresh checker's limit
bound fails first, at one past the limit and well before the device model's limit of 8.

Rows M60 to M69, M102 to M105, M115, M132, M133 and M137 (status ``aimed`` or ``chosen``) show that the
formal jobs can fail, except ``rt_deep``, which fails on the unmodified RTL. M137 lets stage two of the row
pick turn an ACT into a PRE of a bank that has just opened, and assertion a_pre_after_act of ``rt_bmc``
catches it. M136 drops the column hold of a bank with a due miss and M138 counts the hits it holds for the
rank choice, and phases due_col_hold and due_hold_rank of ``unit_schbnk`` catch them. Each was chosen by hand on a line that one job checks, with its fault taken from the operator list, and its test
names the job as ``formal:<sby file>:<task>``. M62 (other entries may close a due read's row) survived
``fv_sch bmc``, because stage two of the row pick and the issue cycle check the same ban again. It lets a
banned entry win the first stage of its group of eight, which delays the other entries of that group while
the due read waits, and phase ban_others of ``unit_schbnk`` now catches that delay (ACT 2 cycles after the
read appears, against 4, and none within 40 cycles with the fault).

``make mutants`` runs every row of the table, the waived ones included, the longest jobs first. It applies
each fault to a copy of the tree and runs its test in the simulator, seed by seed in list order, and stops at
the first failure. A fault is killed when that test fails on a check, an assertion or its cycle watchdog and
the same seed passes in the simulator without the fault. That unfaulted run is taken from the same run's
``make test`` where it passed there, and is otherwise run once for each test and seed, when a row first
reaches that seed. A surviving fault is counted only when every seed of its test passes without the fault. A
build failure or a wall-clock time-out is not a kill. A test named ``formal:<sby file>:<task>`` runs that
SymbiYosys task on the mutated copy, and the fault is killed only when the task fails with a counterexample
and the task passes without the fault, as taken from the same run's ``make formal`` or run once. A row whose
status reads ``equivalent`` names an eqy job or a SymbiYosys proof job in ``dv/mutants/equiv``, which runs
with the unmodified tree as gold and the mutated copy as gate, and passes only when the tool proves the two
equal. The script prints the counts of killed, proved, waived, known and new survivors and rows not run. It
fails on a survivor that is not listed as known, on a row that is not run, and when more than two rows of the
table are waived. A row listed as known whose test already fails without the fault is counted apart and not
run, because its test cannot kill it.

.. list-table:: Mutant results (``make mutants``)
   :header-rows: 1

   * - Result
     - Rows
   * - Killed
     - Every row not listed below, among them M62, M73 (phase ap_limit of ``unit_schbnk``, which programs
       distances past the limit of 1,024 cycles), M83 (the entry ages in the first cycle after reset), M88
       (phase first_group of ``unit_schbnk``, the first rank group after reset), M105, M106 to M115 and
       M116 to M118 (phases wr_recovery and dist_limit of ``unit_schbnk``), M120, M124, M132, M133, M136
       to M138, M140, M142, M143 and M144
   * - Proved equivalent by eqy
     - M09, M20, M37, M100, M101
   * - Waived as equivalent (at most two), reason in the table
     - M25
   * - Surviving, listed as known issues in the table and the README
     - M34, M74, M91, M92, M96, M139, M141, M145, M146

M09 is proved on the return stages of the read port flattened with their FIFOs, M20 on the insert stage of
the queue, and M100 on the ECC unit's own logic with its unchanged submodules as black boxes. The eqy jobs
of M74 and M96 are kept in ``dv/mutants/equiv`` but have not closed: M74's scope split into 12,129
partitions and M96's into 597, of which one stayed open after 15 minutes. M34, M91 and M92 are reset values
of fields that are reloaded before a valid entry reads them, but their readers span most of the controller,
and eqy jobs on the queue with the QoS unit (M92) or with the ECC cache (M91) did not finish. M139, M141
and M145 are defaults or reset values that are reloaded before they are read, and no tool proof was run for
them. M146 joins the two write drains with AND in place of OR. It survives its test and, in a trial run on
a copy of the table, ``top_ecc_wr_stall``, ``top_ecc_rand``, ``top_ecc_hold_overtake`` and
``top_ecc_write_sat``, so no case yet shows a wait that only one of the drains ends.
