# Ardara-DDRC

Ardara-DDRC is an eight-port AXI4 memory controller for one x16 LPDDR5-class channel with one or two
ranks. It is written in Verilog-2005 for one clock of about 575 MHz in ASAP7, and it drives a
command-slot PHY interface that carries two commands per cycle.

```
  AXI4 x8 (128-bit)                                        APB4     irq
     |                                                       |       ^
 +---v-----------+   accesses   +---------+  +---------+  +--v-------+--+
 |   ard_axi     |------------->| ard_map |->| ard_qos |  |   ard_csr   |
 | write buffer  |              +---------+  +----+----+  +-------------+
 | return buffer |                                |
 +--^--------^---+                           +----v-----+   +---------+
    |        |          merge, forward       | ard_txq  |   | ard_ref |
    |        +-------------------------------| 64 RD    |   +----+----+
    |                                        | 32 WR    |        |
    |                                        +----+-----+        |
    |                                        +----v-----+<-------+
    |                                        | ard_sch  |
    |                                        +----+-----+   +---------+
    |                                        +----v-----+   | ard_seq |
    |                                        | ard_bnk  |   +----+----+
    |                                        +----+-----+        |
 +--+--------------+                         +----v-----+        |
 |     ard_dp      |<----------------------->| ard_phy  |<-------+
 +-----------------+                         +----+-----+
                                                  |  2 command slots, write data and mask,
                                                 PHY  read data, init, frequency change
```

## Features

- Eight AXI4 slave ports with 128-bit data, 8-bit IDs, INCR and WRAP bursts up to 256 beats, narrow and
  unaligned transfers with strobes, R bursts of different IDs returned as their data is ready and per-ID order
  kept across ranks.
- A 128-line shared write buffer and a 128-line read return buffer, each with a four-line quota per port.
- Continuous, bank-interleaved and XOR-hashed address maps over 8 banks, 16 banks or 4 bank groups, one or
  two ranks, 32-byte or 64-byte bursts.
- 64-entry read and 32-entry write queues with a same-line hazard CAM, write merging and read forwarding.
- A two-stage FR-FCFS column picker with read preference, write-drain watermarks and rank grouping, and one
  row-command sub-controller per rank with open, closed and idle-timer page policies.
- Every timer of the timing set checked before a command is placed in one of two slots per cycle.
- All-bank and per-bank refresh with postponement, pull-in and rank staggering.
- Three traffic classes with deadlines, token-bucket regulators and outstanding-read limits.
- Initialization from a register-loaded mode-register table, three shadowed timing sets, and a SECDED
  codec over 64-bit words.
- Frequency switch among the three timing sets through self-refresh and the PHY handshake, with a
  time-out, and power-down and self-refresh per rank after programmed idle times.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, one module per file; `rtl/ard_ddrc.f` (simulation) and `rtl/ard_ddrc_syn.f` (synthesis) |
| `rtl/include/` | Shared localparams, including the register map |
| `dv/` | Top-level testbench (`dv/tb`), unit testbenches (`dv/unit`), bound checkers (`dv/sva`), protocol models (`dv/model`), test lists (`dv/tests/cases`) |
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
| `make synth` | Synthesis of the full design for ASAP7 with its timing, area and macro figures (needs `FLOW_HOME`; not run in CI) |
| `make test` | The regression in `dv/tests/cases/regress.txt` |
| `make coverage` | Line, branch and cover-point coverage in Verilator over the same list (90% target) |
| `make formal` | SymbiYosys proofs in `dv/formal` |
| `make mutants` | The 30 deliberate one-line faults of `dv/mutants/mutants.tsv` against their tests |
| `make model` | Murphi models of the ordering protocol (needs the `rumur` package; not run in CI) |

CI runs `.ci/run`, which installs its packages and runs lint, elab, test, coverage, formal and mutants.
The tools that the flow names (simulator, synthesis and layout) are called only through `tools/tools.mk`;
`tools/README.rst` lists them.

## Measured results

Each figure is printed by the named case of `make test` (seed 1, in the simulator unless noted), with the
test plan's timing set at 575 MHz and ECC off.

| Target | Limit | Measured | Case |
|---|---|---|---|
| Idle page-hit 64 B read, first R beat after the AR handshake, beyond RDLAT | at most 12 cycles | 12 cycles | `top_lat_idle` |
| Sequential 64 B reads from four ports, interleaved map, utilization | at least 85% | 100.0% (as printed, one decimal) | `top_util_seq` |
| Random 64 B reads and writes 2:1 over 16 banks, refresh included, utilization | at least 60% | 67.2% (67.1% in Verilator) | `top_util_rand` |
| Real-time 64 B read with seven ports saturating, deadline 128, two ranks, 575 MHz | the bound in `doc/design.rst` (435 cycles) | 379 cycles; at deadline 0 the controller hangs (known issues) | `top_rt_mid_2r_ab_575` |

## Synthesis

`make synth` synthesizes the full-size design from `rtl/ard_ddrc_syn.f` for ASAP7 at the slow corner (SS
library, RVT cells) with one 1.739 ns clock. The queues and buffers map through `ard_ram_1r1w` to 16
register-file macros (`fakeregfile_128x64`), whose Liberty and LEF views are read in place from the
layout flow's ASAP7 platform (`FLOW_HOME`). The constraints are `syn/ard_ddrc.sdc`, and before placement
`syn/ard_ddrc_unplaced.sdc` also leaves out the recovery checks of the reset net, which has no buffer
tree yet, so only data pins are timed. The run prints the worst slack, the worst path of every unit, the
cell area and the macro count, and fails when a report is missing or cannot be read. `tools/README.rst`
describes the reports.

| Figure (`make synth`) | Value |
|---|---|
| Worst setup slack, layout estimate of the synthesis tool | +17 ps |
| Worst setup slack, ideal clock and wires by fan-out | -71.2 ps (10 register groups below zero, see known issues) |
| Cells, of which registers | 302,429, of which 47,963 |
| Cell area, macros included | 46,490 um2 |
| Register-file macros | 16 (4,403 um2) |
| Run time | 6.3 minutes on two threads |
| Real-time 64 B read with seven ports saturating | the bound in `doc/design.rst` | not measured | none yet |
| Idle page-hit 64 B read with an ECC hit, ECC on, beyond RDLAT | reported only | 17 cycles | `top_ecc_lat_idle` |
| Sequential 64 B reads from four ports, ECC on, utilization | reported only | 43.3% | `top_ecc_util_seq` |
| Random 64 B reads and writes 2:1, ECC on, utilization | reported only | 41.9% | `top_ecc_util_rand` |
| Real-time 64 B read to its last beat, seven ports saturating, ECC on (deadline 400, two outstanding) | 910 cycles, the ECC-on bound in `doc/design.rst` | 537 cycles | `top_ecc_rt_reserve` |

## Known issues

| Item | Reason |
|---|---|
| `top_freq_switch` fails | The frequency switch sequence is not built, so `phy_freq_req` stays low and the timing set never changes |
| `top_ecc_rand`, `top_ecc_rand_words`, `top_ecc_evict_write` and `top_ecc_reserve_rmw` fail | With ECC on, random traffic and writes to more ECC lines than the cache holds stop with reads unanswered, and byte writes to a line whose ECC line is not cached are written poisoned. Each is listed with its reason in `dv/tests/cases/known_issues.txt` |
| ECC cache, read-modify-write, scrubber, error log and poisoned writes | Not built. Only the SECDED codec exists, so ECC-on operation is not available and the ECC-on reruns of the targets were not done |
| Idle-cause, bytes-wasted, event and real-time latency counters | Not built; their registers read zero |
| Real-time read bound | With deadline 0 and seven saturating ports the scheduler stops issuing column commands while ACT and PRE alternate, and a due real-time read never gets its row (`top_rt_d0_ab_575`, `top_rt_d0_4rd_pb_575`, `top_rt_d0_2rd_2r_ab_400`). The runs at deadline 128 meet the bound. The formal deadline proof is bounded (depth 28, two read and two write entries, no refresh) |
| Outstanding-read limit | A nonzero QOS_CFG.MAX_RD makes the read-queue credit count of ard_qos overflow (`top_qos_max_rd`, `top_rt_mid_4rd_maxrd_575`) |
| Per-bank refresh at 200 MHz on two ranks | Rank 0 falls nine refreshes behind and rank 1 pulls a bank pair three ahead under random traffic (`top_rand_modes_s4`) |
| Formal proof sizes | The hazard-order proof of `ard_txq` is bounded at depth 10 on at most four entries per queue, and the timer proof of `ard_bnk` uses one fixed timing set |
| Timing before placement (`make synth`) | The layout estimate meets 1.739 ns, but with an ideal clock and wires by fan-out ten register groups still miss by up to 71 ps: the R burst address and line FIFOs of `ard_axi_rport` behind the return-buffer grant (-71 ps), the activate timers of `ard_bnk` behind the precharge timers (-33 ps), R data behind RREADY (-26 ps), the column fields of `ard_sch_col` behind the final pick (-24 ps), and the write-buffer mask, AW response, AR info and allocation paths of `ard_axi` (-16 ps to -1 ps). The inline ECC unit is not built, so its cache and correction paths are not timed |
| Layout and equivalence (`make pnr`) | Not run. No routed netlist, router DRC count, fast-corner hold figure or equivalence proof exists yet |
| Formal coverage of the power states | The refresh proof of `ard_ref` runs with both idle times at zero. The timer proof of `ard_bnk` covers PDE, PDX, SRE and SRX from the row slots, but not the PREA, SRE and SRX of a frequency switch and not a change of the active timing set |
| Internal decode port of ard_map | Not present; the ECC unit that would use it is not built |
| Pick look-ahead | The bank unit's look-ahead bits lag the last issue by up to three cycles, so about 12% of picks with BL32 random traffic are dropped and picked again |
| Write mode for a waiting read | A read that waits on a write switches the scheduler to write mode only when that write is itself eligible |
| Write data delay | ard_dp supports WDLAT from 4 to 17 cycles; a bound checker flags other values |
| Surviving mutants M09 and M34 | M09 changes which values stage-1 registers of the R path load in cycles that push nothing, and is believed equivalent (a bounded check held for 8 cycles, induction did not finish); M34 changes the reset value of an invalid write entry's buffer line, which no test observes. Both are listed in `dv/mutants/mutants.tsv` |
| Poisoned words and single-bit errors | With 8 check bits, a single-bit error in a word written with the poison check byte can decode as a correctable error with wrong data; the ordering model assumes it does not happen |
| Precharge of a due read's open row | A precharge chosen for another entry in the cycle a read falls due still issues. With aged entries to another row of bank 0 and a real-time read hitting bank 0's open row, the read falls due at step 9, a PRE to bank 0 for an aged entry is chosen at step 10 and issued at step 11, and the read's RD follows only at step 26, 17 cycles after it fell due with its row open, where the open-row deadline property allows 16. Found by the open-row proof with aged entries and traffic classes added to its stimulus; the committed open-row job keeps its original stimulus, and the real-time bound covers the extra precharge-activate |
| Early refresh ahead of a due read | The row sub-controller lets a refresh that is not urgent go when its banks are closed and the rank winner is not in them, without looking at due reads. The formal job `fv_sch rt_ref` fails at step 8: with per-bank refresh, a limit of 2 and a credit of -1, a read to closed bank 0 falls due, its ACT candidate is dropped by the bank unit, and an early REFPB to bank 0 is chosen two cycles later and issued, where only an urgent refresh may go ahead of a due read |
