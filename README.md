# Ardara-DDRC

Ardara-DDRC is an eight-port AXI4 memory controller for one x16 LPDDR5-class channel with one or two
ranks. It is written in Verilog-2005 for one clock of about 575 MHz in ASAP7, and it drives a
command-slot PHY interface that carries two commands per cycle.

```
  AXI4 x8 (128-bit)                                        APB4     irq
     |                                                       |       ^
 +---v-----------+   accesses   +---------+  +---------+  +--v-------+--+
 |   ard_axi     |------------->| ard_map |->| ard_qos |  |   ard_csr   |
 | write buffer  |              +----^----+  +----+----+  |  counters   |
 | return buffer |                   |            |       +-------------+
 +--^--------^---+                   |       +----v-----+   +---------+
    |        |   merge, forward      |       | ard_txq  |   | ard_ref |
    |        +-----------------------|-------| 64 RD    |   +----+----+
    |                                |       | 32 WR    |        |
    |                        internal|       +--+----+--+        |
    |                        accesses|          |    |           |
    |                           +----+----+     |    |           |
    |                           | ard_ecc |<----+    |           |
    |                           | cache,  | pin, +---v------+<---+
    |                           | scrub,  | grant| ard_sch  |
    |                           | log     |      +----+-----+   +---------+
    |                           +----^----+      +----v-----+   | ard_seq |
    |                                |           | ard_bnk  |   +----+----+
    |                    check bytes |           +----+-----+        |
 +--+--------------+                 |           +----v-----+        |
 |     ard_dp      |<----------------+---------->| ard_phy  |<-------+
 | encode, decode  |                             +----+-----+
 +-----------------+                                  |  2 command slots, write data and mask,
                                                     PHY  read data, init, frequency change
```

## Features

- Eight AXI4 slave ports with 128-bit data, 8-bit IDs, INCR and WRAP bursts up to 256 beats, narrow and
  unaligned transfers with strobes. R bursts of different IDs on one port are returned as their data is
  ready, and same-ID order is kept across ranks.
- A 128-line shared write buffer and a 128-line read return buffer, each with a four-line quota per port.
- Continuous, bank-interleaved and XOR-hashed address maps over 8 banks, 16 banks or 4 bank groups, one or
  two ranks, 32-byte or 64-byte bursts.
- 64-entry read and 32-entry write queues with a same-line hazard CAM, write merging and read forwarding.
- A two-stage FR-FCFS column picker with read preference, write-drain watermarks and rank grouping, and one
  row-command sub-controller per rank with open, closed and idle-timer page policies.
- Every timer of the timing set checked before a command is placed in one of two slots per cycle.
- All-bank and per-bank refresh with postponement, pull-in and rank staggering.
- Three traffic classes with deadlines, token-bucket regulators, aging and outstanding-read limits. A due
  real-time read passes its priority to the writes it waits for.
- Inline SECDED ECC over 64-bit words, switched on at run time: a 16-line check-byte cache with per-word
  valid and dirty bits and four lines kept for real-time reads, ECC fills and write-backs as internal
  accesses, correction on the read path, SLVERR on uncorrectable or poisoned words, an error log with
  interrupts, a background scrubber and a memory initializer.
- Initialization from a register-loaded mode-register table and three shadowed timing sets.
- Frequency switch among the three timing sets through self-refresh and the PHY handshake, with a
  time-out, and power-down and self-refresh per rank after programmed idle times.
- Performance counters: every cycle attributed to read data, write data or one of five idle causes, wasted
  bytes per burst size, command counts, and per real-time port the worst read latency and late reads.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, one module per file; `rtl/ard_ddrc.f` (simulation) and `rtl/ard_ddrc_syn.f` (synthesis) |
| `rtl/include/` | Shared localparams, including the register map |
| `dv/` | Top-level testbench (`dv/tb`), unit testbenches (`dv/unit`), bound checkers (`dv/sva`), proofs (`dv/formal`), protocol models (`dv/model`), mutants (`dv/mutants`), test lists (`dv/tests/cases`) |
| `doc/` | Interface specification, design, test plan and design review (reStructuredText) |
| `sw/` | C register header |
| `syn/` | Constraints |
| `tools/` | Tool-specific commands; see `tools/README.rst` |

## Running

Run `make test` for the regression: unit and top-level tests, each in the simulator and in Verilator, on
fixed seeds. It ends with `N passed, N failed`, and cases listed in `dv/tests/cases/known_issues.txt` are
reported but not counted. `ONLY=regex` runs part of the list and `SIMS=sim` skips Verilator.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang `-Wextra` on the simulation and synthesis builds |
| `make elab` | Elaboration check of the synthesis build: no latch, loop, undriven or multiply driven net |
| `make test` | The regression in `dv/tests/cases/regress.txt` |
| `make coverage` | Line, branch and cover-point coverage in Verilator over the same list (90% target) |
| `make formal` | SymbiYosys proofs in `dv/formal` |
| `make mutants` | The 30 deliberate one-line faults of `dv/mutants/mutants.tsv` against their tests |
| `make synth` | Synthesis of the full design for ASAP7 with its timing, area and macro figures (needs `FLOW_HOME`; not run in CI) |
| `make model` | Murphi models of the ordering protocol (needs the `rumur` package; not run in CI) |

CI runs `.ci/run`, which installs its packages and runs lint, elab, test, coverage, formal and mutants.
The tools that the flow names (simulator, synthesis and layout) are called only through `tools/tools.mk`;
`tools/README.rst` lists them.

## Measured results

Each figure is printed by the named case of `make test` (seed 1, in the simulator unless noted), with the
test plan's timing set at 575 MHz and ECC off unless the row says otherwise.

| Target | Limit | Measured | Case |
|---|---|---|---|
| Idle page-hit 64 B read, first R beat after the AR handshake, beyond RDLAT | at most 12 cycles | 12 cycles | `top_lat_idle` |
| Sequential 64 B reads from four ports, interleaved map, utilization | at least 85% | 99.9% | `top_util_seq` |
| Random 64 B reads and writes 2:1 over 16 banks, refresh included, utilization | at least 60% | 65.5% (66.1% in Verilator) | `top_util_rand` |
| Idle page-hit 64 B read with power-down enabled, beyond RDLAT | 12 cycles plus the wake-up cost XP | 17 cycles (XP is 5) | `top_pwr_latency` |
| Real-time 64 B read to its last beat, ECC on, deadline 400, two outstanding | 910 cycles, the ECC-on bound in `doc/design.rst` | 542 cycles (563 in Verilator) | `top_ecc_rt_reserve` |
| Idle page-hit 64 B read with an ECC hit, ECC on, beyond RDLAT | reported only | 17 cycles | `top_ecc_lat_idle` |
| Sequential 64 B reads from four ports, ECC on, utilization | reported only | 45.3% | `top_ecc_util_seq` |
| Random 64 B reads and writes 2:1, ECC on, utilization | reported only | 40.6% (39.6% in Verilator) | `top_ecc_util_rand` |

The real-time read bound is checked on every read of port 0 while ports 1 to 7 saturate the controller
with row-missing reads, full and partial writes and same-line chains. The testbench computes the bound of
`doc/design.rst` from the programmed set, and each case fails on any read that exceeds it. The table gives
the worst latency from the AR handshake to the last R beat, seeds 1 and 2, in the simulator and in Verilator.

| Case | Settings | Bound (cycles) | Worst, simulator | Worst, Verilator |
|---|---|---|---|---|
| `top_rt_d0_2rd_2r_ab_400` | deadline 0, two reads, two ranks, all-bank, 400 MHz, chain lines | 252 | 199 / 184 | 211 / 179 |
| `top_rt_d0_4rd_pb_575` | deadline 0, four reads, one rank, per-bank, 575 MHz | 311 | 201 / 201 | 217 / 215 |
| `top_rt_d0_ab_575` | deadline 0, one read, one rank, all-bank, 575 MHz | 284 | 240 / 268 | 256 / 262 |
| `top_rt_d0_rdbg_575` | deadline 0, one read, read-only background, 575 MHz | 284 | 256 / 262 | 266 / 258 |
| `top_rt_mid_2r_ab_575` | deadline 128, one read, two ranks, all-bank, 575 MHz, chain lines | 435 | 324 / 378 | 409 / 410 |
| `top_rt_mid_4rd_2r_pb_400` | deadline 128, four reads, two ranks, per-bank, 400 MHz | 361 | 314 / 315 | 307 / 360 |
| `top_rt_mid_4rd_maxrd_575` | deadline 128, four reads, MAX_RD 4, 575 MHz | 520 | 459 | 527 (known issue) |
| `top_rt_mid_pb_400_lim2` | deadline 128, one read, per-bank, refresh limit 2, 400 MHz | 280 | 236 / 248 | 246 / 250 |

## Synthesis

`make synth` synthesizes the full-size design from `rtl/ard_ddrc_syn.f` for ASAP7 at the slow corner (SS
library, RVT cells) with one 1.739 ns clock. The queues and buffers map through `ard_ram_1r1w` to 16
register-file macros (`fakeregfile_128x64`), whose Liberty and LEF views are read in place from the
layout flow's ASAP7 platform (`FLOW_HOME`). The constraints are `syn/ard_ddrc.sdc`, and before placement
`syn/ard_ddrc_unplaced.sdc` also leaves out the recovery checks of the reset net, which has no buffer
tree yet, so only data pins are timed. The run prints the worst slack, the worst path of every unit, the
cell area and the macro count, and fails when a report is missing or cannot be read. `tools/README.rst`
describes the reports. The figures below were measured on the design with inline ECC, before the last
change to the refresh condition of the row sub-controller.

| Figure (`make synth`) | Value |
|---|---|
| Worst setup slack, layout estimate of the synthesis tool | +26 ps |
| Worst setup slack, ideal clock and wires by fan-out | -130.7 ps (four units below zero, see known issues) |
| Cells, of which registers | 453,748, of which 76,081 |
| Cell area, macros included | 67,920 um2 |
| Register-file macros | 16 (4,403 um2) |
| Run time | 3.3 minutes on four threads |

## Known issues

| Item | Reason |
|---|---|
| Random traffic with ECC on hangs (`top_ecc_rand`, `top_ecc_rand_words`, `top_ecc_evict_write`) | A port write held in the insert register of `ard_qos` by the same-line hold blocks the insert of an ECC write-back, so no dirty cache line is freed, writes get no line grant and reads wait for check bytes. Random ECC-on traffic stops after a few hundred accesses. Directed ECC cases pass |
| Read-modify-write is off | It is built in `ard_txq` and `ard_dp` and unit tested, but `dp_rmw_en` is tied low at the top level. A sub-word write with ECC on therefore writes each partly covered 64-bit word whole with the poison check byte, so the word's other bytes are lost and later reads of it get SLVERR, with B OKAY, as the specification states for this release. `top_ecc_reserve_rmw` fails on this |
| Poisoned words and forwarding | A write entry with a poisoned word is never a forward source; a read of it waits for the write and gets SLVERR from the DRAM copy, rather than a forward with SLVERR |
| ECC-on real-time bound | Checked only by `top_ecc_rt_reserve` (one rank, all-bank refresh). The saturating `top_rt_*` cases are not run with ECC on, because random ECC-on traffic hangs |
| Real-time bound behind a finished burst (`top_rt_mid_4rd_maxrd_575`) | The R channel of `ard_axi_rport` retires its four burst slots in AR order, while the interface specification counts only unfinished bursts. A burst that finishes ahead of an older burst of another ID keeps its slot until the older one finishes, and a new AR waits in the AR FIFO for the oldest burst of the port, which no term of the real-time bound covers. In Verilator, seed 1, a real-time read of ID 2 waited there 319 cycles with three reads unfinished (so QOS_CFG.MAX_RD 4 did not hold it) and took 527 cycles to its last R beat against the bound of 520, of which 204 from its insert. The bound is kept, and the slot table must free any finished slot |
| ECC cache write-backs | A dirty line is written back only when it is chosen as a victim or flushed, so a miss that finds only dirty lines is refused until a write-back's WR issues |
| Per-bank refresh at 200 MHz on two ranks (`top_rand_modes_s4`) | The device model starts its refresh count at the PHY init handshake, 74 cycles before the controller starts at RUNNING, and checks each bank pair against tREFI while the rotation takes 8 x tREFIpb. The specification must fix one start point and one per-pair window |
| Refresh share of the refresh-cause counter case (`top_cnt_idle_ref`) | Refresh is the largest idle cause of the window (24.0%), but the case also asks for a quarter of all cycles, which the window cannot reach while the first eight intervals are postponed to the limit |
| Refresh at the limit and a chosen activate | An activate already chosen for issue can still go to a bank of the refresh in the first cycle the refresh becomes urgent, so the refresh waits for that row's RAS |
| Timing before placement (`make synth`) | The layout estimate meets 1.739 ns. With an ideal clock and wires by fan-out four units miss: the R burst address and line registers of `ard_axi_rport` behind the return-buffer grant (-130.7 ps, after two attempts that reached -71.2 ps before the counters' latency stamps were added), the counter pipeline of `ard_csr_cnt` (-35.3 ps), the line-valid update of `ard_ecc_cache` (-19.4 ps) and the activate timers of `ard_bnk` (-15.8 ps). The APB input delay is budgeted at 550 ps, the same as the AXI ports |
| Layout and equivalence (`make pnr`) | Not run. No routed netlist, router DRC count, fast-corner hold figure, equivalence proof or gate-level test exists yet |
| Formal real-time bound | `fv_sch rt_bmc` runs at depth 21, and a violation of the bound can occur no earlier than step 49, so the proof checks the harness but not the bound. The bound is checked in simulation by the same checker in `unit_schbnk` and at the top level |
| Formal cover of a long real-time wait | `fv_sch rt_cover` is not run by `make formal`: its cover of an RD after a wait of 16 cycles stays undecided at step 20 after more than ten minutes. It reaches two due reads and an urgent refresh during a wait, and runs by hand with `make formal FORMAL_JOBS=sch/fv_sch.sby:rt_cover` |
| Precharge of a due read's open row | A precharge chosen for another entry in the cycle a read falls due still issues, so the read pays one more precharge and activate, which the bound's precharge-activate term covers. Found by the open-row proof with aged entries added to its stimulus; the committed open-row job keeps its original stimulus |
| Formal proof sizes | The hazard-order proof of `ard_txq` is bounded at depth 10 on at most four entries per queue. The timer proof of `ard_bnk` uses one fixed timing set and does not cover the PREA, SRE and SRX of a frequency switch. The refresh proof of `ard_ref` runs with both idle times at zero |
| Pick look-ahead | The bank unit's look-ahead bits lag the last issue by up to three cycles, so about 12% of picks with BL32 random traffic are dropped and picked again |
| Write mode for a waiting read | A read that waits on a write switches the scheduler to write mode only when that write is itself eligible |
| Write data delay | ard_dp supports WDLAT from 4 to 17 cycles; a bound checker flags other values |
| Surviving mutants M09, M34 and M37 | M09 changes which values stage-1 registers of the R path load in cycles that push nothing, and is believed equivalent (a bounded check held for 8 cycles, induction did not finish); M34 changes the reset value of an invalid write entry's buffer line, which no test observes; M37 changes the reset value of the data path's scrub error flags, which the scrubber reads only masked by flags that reset to zero. No equivalence proof was run for any of them. All three are listed in `dv/mutants/mutants.tsv` |
| Poisoned words and single-bit errors | With 8 check bits, a single-bit error in a word written with the poison check byte can decode as a correctable error with wrong data; the ordering model assumes it does not happen |
| File size | `ard_txq.v`, `ard_ecc_cache.v` and `ard_bnk.v` hold more than 600 lines of logic each and are not yet split |
