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
- 64-entry read and 32-entry write queues with a same-line hazard CAM, write merging and read forwarding,
  a hold register per port for a write that waits for an older write of its line, one for scrub and
  initialization writes, and no later port write entering ahead of a held write on its line.
- A two-stage FR-FCFS column picker with read preference, write-drain watermarks and rank grouping, and one
  row-command sub-controller per rank with open, closed and idle-timer page policies.
- Every timer of the timing set checked before a command is placed in one of two slots per cycle.
- All-bank and per-bank refresh with postponement, pull-in and rank staggering.
- Three traffic classes with deadlines, token-bucket regulators, aging at the insert arbiters and in the
  queues, and outstanding-read limits. Aged reads and writes get turns of the data bus against the other direction's watermarks and drains. A due
  real-time read passes its priority to the writes it waits for and to the older reads of their line; with
  ECC on a late one also passes it to a sub-word write's RMW fill and to the check-byte lookups of that
  chain. With ECC on at most one unissued write per line is queued.
- Inline SECDED ECC over 64-bit words, switched on at run time: a 16-line check-byte cache with per-word
  valid and dirty bits, at most 12 lines taken by other traffic so that four stay clean for real-time
  reads, lookups served in rotation with a write drain after a programmed number of refusals, ECC fills
  and write-backs as internal accesses with 16 read entries kept for the fills, read-modify-write for
  sub-word writes, correction on the read path, SLVERR on uncorrectable or poisoned words (an odd-weight
  poison pattern that no single-bit error turns into good data), an error log with interrupts, a
  background scrubber and a memory initializer.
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

Run `make test` for the regression: unit and top-level tests on fixed seeds. Verilator runs every seed of
every case, and the simulator runs the first seed of each case. The runner prints the simulator runs that it
left out, and `make regress` runs them. It ends with `N passed, N failed`, and cases listed in
`dv/tests/cases/known_issues.txt` are reported but not counted. `ONLY=regex` runs part of the list, and
`SIMS=sim` skips Verilator, in which case the simulator runs every seed.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang `-Wextra` on the simulation and synthesis builds |
| `make elab` | Elaboration check of the synthesis build: no latch, loop, undriven or multiply driven net |
| `make test` | The regression in `dv/tests/cases/regress.txt`, every seed in Verilator and the first seed of each case in the simulator |
| `make regress` | The same list with every case and seed in both simulators, run before a release (not run in CI) |
| `make coverage` | Line, branch and cover-point coverage from the Verilator leg of the last `make test` (90% target, every cover point hit) |
| `make formal` | SymbiYosys proofs in `dv/formal` |
| `make mutants` | The deliberate one-line faults of `dv/mutants/mutants.tsv` against their tests or proofs, where a failure kills only when the same seed or proof passes without the fault |
| `make synth` | Synthesis of the full design for ASAP7 with its timing, area and macro figures (needs `FLOW_HOME`; not run in CI) |
| `make gate` | `top_smoke` and `top_ecc_smoke` on the synthesized netlist from unknown flops (needs `FLOW_HOME`; not run in CI) |
| `make model` | Murphi models of the ordering protocol (needs the `rumur` package; not run in CI) |
| `make pnr` | Synthesis, layout and equivalence check of each unit for ASAP7 at the slow and fast corners (needs `FLOW_HOME`; not run in CI) |

The last `make regress` passed on commit 86d61d4, an earlier RTL: 505 runs passed and none failed, and
`top_cnt_idle_ref` failed in both simulators as its listed known issue. It took about 7 minutes of wall time
with seven jobs and 3,145 s of CPU time. It has not been run on the current RTL.

CI runs `.ci/run`, which installs its packages, starts `make formal` in the background and runs lint,
elab, test, coverage and mutants beside it, with job counts from the core count, and prints each stage's
wall and CPU time. It prints the CPU time of the whole run beside its target of 9,000 s (75 minutes over two
cores), and it fails when the CPU time reaches 12,000 s (100 minutes over two cores). The Verilator leg of
`make test` is built with coverage, and `make coverage` reads its data rather than running the list again.

The whole `.ci/run` on a clean clone of commit a68da37 with an empty `HOME` ran on an otherwise idle
eight-core machine and passed in 1,433 s of wall time. Its CPU time was 10,545 s, 1,545 s above the target
of 9,000 s (75 minutes over two cores) and below the limit of 12,000 s, so the target is missed. The mutant
stage grew from 1,899 s to 3,318 s with the 26 rows on the aged-miss and write-back rules, of which the 12
listed survivors run every seed of their test, and the test stage grew with the new flood, write-back
refresh, self-refresh and scheduler bench runs. No run was trimmed to meet the target. Later commits change
only the README and the documents.

| Stage | Wall | CPU | Result |
|---|---|---|---|
| lint | 31 s | 30 s | pass |
| elab | 1 s | 1 s | pass |
| test (`make formal` started beside it) | 884 s | 7,185 s | pass: 503 runs passed, 0 failed, `top_cnt_idle_ref` and `top_util_seq_streams_qos_pb_k26` failed in both simulators as listed |
| coverage | 6 s | 5 s | pass: 99.7% of lines, 99.0% of branch arms, 98 of 98 cover points |
| formal (its wait; the proofs ran 922 s beside the regression) | 0 s | 0 s | pass: 11 jobs passed, `rt_deep` failed at step 28 as listed |
| mutants | 510 s | 3,318 s | pass: 118 killed, 5 proved equivalent, 1 waived, 22 listed survivors |

The tools that the flow names (simulator, synthesis and layout) are called only through `tools/tools.mk`;
`tools/README.rst` lists them.

## Measured results

Each figure is printed by the named case of `make test` (seed 1, in the simulator unless noted), with the
test plan's timing set at 575 MHz and ECC off unless the row says otherwise. The figures are from the
whole `.ci/run` on a clean clone of commit a68da37.

| Target | Limit | Measured | Case |
|---|---|---|---|
| Idle page-hit 64 B read, first R beat after the AR handshake, beyond RDLAT | at most 12 cycles | 12 cycles | `top_lat_idle` |
| Sequential 64 B reads from four ports, interleaved map, utilization | at least 85% | 100.0% | `top_util_seq` |
| The same with a stream of its own per port, from p x 2^26 or p x 2^20 | at least 85% | 94.5% (96.1% outside refresh) | `top_util_seq_streams_k26`, `top_util_seq_streams_k20` |
| The same from p x 2^24 with port 0 real-time and port 1 low-latency | at least 85% | 88.6% | `top_util_seq_streams_qos_k24` |
| The same from p x 2^28 with per-bank refresh | at least 85% | 87.8% | `top_util_seq_streams_pb_k28` |
| The same from p x 2^30 with the ID of each read its line index modulo 16 | at least 85% | 96.5% | `top_util_seq_streams_ids_k30` |
| The same from p x 2^26 with the idle-timer page policy | at least 85% | 96.2% | `top_util_seq_streams_timer_k26` |
| The same from p x 2^30 on two ranks (ports 0 and 1 on rank 0, ports 2 and 3 on rank 1) | at least 85% | 91.2% | `top_util_seq_streams_2r_k30` |
| The same from p x 2^26 with port 0 real-time, port 1 low-latency and per-bank refresh | at least 85% | 84.2%, a listed known failure | `top_util_seq_streams_qos_pb_k26` |
| Random 128 B reads of seven ports while the eighth holds RREADY low, reads finished per port in 15,000 cycles | every read completes, and each of the seven ports finishes one at least every 2,000 cycles | 135 to 137 (136 to 138 in Verilator) | `top_util_rand_held` |
| Random 64 B reads and writes 2:1 over 16 banks, refresh included, utilization | at least 60% | 70.4% (69.8% in Verilator) | `top_util_rand` |
| Idle page-hit 64 B read with power-down enabled, beyond RDLAT | 12 cycles plus the wake-up cost XP | 17 cycles (XP is 5) | `top_pwr_latency` |
| Real-time 64 B read to its last beat, ECC on, deadline 400, two outstanding | 1,500 cycles, the ECC-on bound in `doc/design.rst` | 584 cycles | `top_ecc_rt_reserve` |
| Idle page-hit 64 B read with an ECC hit, ECC on, beyond RDLAT | reported only | 17 cycles | `top_ecc_lat_idle` |
| Sequential 64 B reads from four ports, ECC on, utilization | reported only | 71.5% | `top_ecc_util_seq` |
| Random 64 B reads and writes 2:1, ECC on, utilization | reported only | 48.5% | `top_ecc_util_rand` |
| Worst read wait with ECC on, AR handshake to first beat, every port best-effort | the worst wait of the interface specification, computed by the case from its setting (46,924,745 cycles on seed 1) | 7,985 cycles (7,251 on seed 2 in Verilator) | `top_ecc_rand` |
| The same, every port low-latency | the worst wait of the interface specification | 9,647 cycles (6,786 on seed 2 in Verilator) | `top_cnt_rand_ecc` |
| Worst read wait under three or four write streams, AR handshake to last beat, AGE 200 | the aging bound S of the interface specification, 21,106 cycles | 1,406 best-effort, 1,413 low-latency (4,695 and 6,137 in Verilator) | `top_age_wr_load` |
| The same with ECC on | S plus the ECC fill wait F, 35,594 cycles | 2,134 best-effort, 2,004 low-latency | `top_age_wr_load_ecc` |
| Held port write under other ports' write streams, ECC on | reported only | 1,328 cycles | `top_ecc_wr_stall` |
| Later same-line writes of other ports answered ahead of a held write, ECC on | none | 0 | `top_ecc_hold_overtake` |
| Single-bit flips of a poisoned word (all 64 data and 8 check bits), ECC on | no OKAY read | 0 OKAY reads of 72 | `top_ecc_poison_flip` |
| Best-effort 64 B write under four low-latency write streams, AW to B | the write bound of the interface specification, 7,261 cycles | 269 cycles | `top_insert_age_wr` |
| Best-effort 64 B reads under seven low-latency ports' 256 B read streams, AR to last beat, AGE 206 | S, 21,124 cycles | 529 cycles | `top_insert_age_rd` |
| Best-effort 64 B read of another row of a bank whose open row seven ports keep reading, AR to last beat, AGE 169, REFI 3,146 | S, 20,689 cycles | 230 cycles | `top_insert_age_bank_flood` |
| The same with REF.EN 0, 8 banks, AGE 146 | S, 20,944 cycles | 207 cycles | `top_insert_age_bank_flood_noref` |
| The same with REFI 4,500 | S, 20,365 cycles | 230 cycles | `top_insert_age_bank_flood_refi4500` |
| Low-latency 64 B reads under real-time read streams, AR to last beat | S, 21,148 cycles | 607 cycles | `top_insert_age_ll_rt` |
| Best-effort write held behind a sub-word write of its line under low-latency write streams, ECC on, AW to B | the write bound with the hold, 64,848 cycles | 657 cycles | `top_insert_age_held_wr` |
| Eight real-time ports on hot lines, ECC on, worst read wait from the AR handshake | each read's bound with one further read per access in flight | 1,037 cycles (947 to 1,332 over seeds 1 to 4 in Verilator) | `top_rt_hot_lines` |
| Port 0 real-time reads whose lookups are refused while seven real-time ports read hot lines, ECC on | the same | 319 cycles, its write-back 46 cycles after the AR handshake | `top_rt_wb_bar` |
| Commands inside set 0's rules from `phy_init_start` on, repeated initialization after a switch to set 1 or 2 | none | 0 | `top_reinit_slow_set`, `top_reinit_slow_set_pb`, `top_reinit_slow_set2`, `top_reinit_slow_set2_pb` |

The real-time read bound is checked on every read of port 0 while ports 1 to 7 saturate the controller
with row-missing reads, full and partial writes and same-line chains. The testbench computes the bound of
`doc/design.rst` from the programmed set for each read, with the terms of a blocking write (its older
reads, and with ECC off a same-line write chain; with ECC on the sub-word write, the ECC fill and the
write-back of a line past 12) where the case sends writes to the real-time read's lines, and each case
fails on any read that exceeds it. The due-read checker bound into the scheduler checks the same terms
from the cycle a read falls due. A further real-time read ahead of the checked one adds a
precharge-activate term and that read's own additions, and where a case cannot tell which reads are ahead,
each is taken to carry the checked read's additions. The table gives the worst latency from the AR handshake
to the last R beat in the `make test` run of the `.ci/run` on commit a68da37: seed 1 in the simulator and
seeds 1 to 4 in Verilator in seed order (seeds 1 and 3 for `top_rt_ecc_modes`, whose seeds 2 and 4 pick
32 B bursts, for which the document gives no bound). Cases with chain lines carry the blocking-write terms,
which is why their bounds are far above the ECC-off D + 285 and ECC-on D + 660 of a read with no same-line
write. The front end of the bound counts 2 + 2k cycles for k ports programmed real-time. The two-due-read cases give D1 and D2 apart.

| Case | Settings | Bound (cycles) | Worst, simulator (seed 1) | Worst, Verilator (seeds 1 to 4) |
|---|---|---|---|---|
| `top_rt_d0_ab_575` | deadline 0, one read, one rank, all-bank, 575 MHz | 285 | 275 | 239 / 228 / 237 / 262 |
| `top_rt_d0_4rd_pb_575` | deadline 0, four reads, one rank, per-bank, 575 MHz | 399 | 193 | 170 / 161 / 175 / 170 |
| `top_rt_mid_2r_ab_575` | deadline 128, one read, two ranks, all-bank, 575 MHz, chain lines | 1224 | 337 | 380 / 327 / 334 / 315 |
| `top_rt_mid_4rd_2r_pb_400` | deadline 128, four reads, two ranks, per-bank, 400 MHz | 428 | 237 | 252 / 279 / 246 / 251 |
| `top_rt_d0_2rd_2r_ab_400` | deadline 0, two reads, two ranks, all-bank, 400 MHz, chain lines | 1860 | 182 | 201 / 170 / 224 / 185 |
| `top_rt_mid_pb_400_lim2` | deadline 128, one read, per-bank, refresh limit 2, 400 MHz | 281 | 250 | 241 / 247 / 235 / 244 |
| `top_rt_d0_rdbg_575` | deadline 0, one read, read-only background, 575 MHz | 285 | 251 | 245 / 244 / 250 / 247 |
| `top_rt_mid_4rd_maxrd_575` | deadline 128, four reads, MAX_RD 4, 575 MHz | 608 | 384 | 393 / 375 / 393 / 375 |
| `top_rt_ecc_d0_ab_575` | deadline 0, one read, one rank, all-bank, 575 MHz | 660 | 309 | 287 / 306 / 334 / 295 |
| `top_rt_ecc_d0_4rd_pb_575` | deadline 0, four reads, one rank, per-bank, 575 MHz | 1899 | 239 | 260 / 274 / 254 / 247 |
| `top_rt_ecc_d0_2rd_2r_ab_400` | deadline 0, two reads, two ranks, all-bank, 400 MHz, chain lines | 2848 | 242 | 249 / 272 / 231 / 237 |
| `top_rt_ecc_mid_4rd_2r_pb_400` | deadline 128, four reads, two ranks, per-bank, 400 MHz | 1584 | 294 | 291 / 323 / 289 / 298 |
| `top_rt_ecc_mid_2r_ab_575` | deadline 128, one read, two ranks, all-bank, 575 MHz, chain lines | 2082 | 432 | 417 / 409 / 414 / 352 |
| `top_rt_ecc_d0_rdbg_575` | deadline 0, one read, read-only background, 575 MHz | 660 | 314 | 291 / 291 / 317 / 294 |
| `top_rt_ecc_modes` | run-time modes chosen by the seed (bound per seed) | 579 (seed 1) / 328 (seed 3) | 235 | 210 / 145 |
| `top_rt_ecc_subword` deadline 0 | behind a best-effort sub-word write of its line, deadline 0 and 128 | 1942 | 423 | 434 / 389 / 419 / 400 |
| `top_rt_ecc_subword` deadline 128 | behind a best-effort sub-word write of its line, deadline 0 and 128 | 2070 | 541 | 538 / 518 / 527 / 524 |
| `top_rt_ecc_subword_2r` deadline 0 | the same with two ranks | 1508 | 302 | 314 / 309 / 303 / 323 |
| `top_rt_ecc_subword_2r` deadline 128 | the same with two ranks | 1636 | 404 | 394 / 402 / 410 / 399 |
| `top_rt_ecc_dirty_fill` deadline 0 | every ECC line dirty below the watermark, then misses, deadline 0 | 660 | 153 | 166 / 156 / 157 / 155 |
| `top_rt_chain` deadline 0 | same-line write chains ahead of the read, deadline 0 and 128, 575 MHz | 1090 | 259 | 304 / 278 / 294 / 263 |
| `top_rt_chain` deadline 128 | same-line write chains ahead of the read, deadline 0 and 128, 575 MHz | 1218 | 428 | 435 / 457 / 423 / 439 |
| `top_rt_ecc_chain` deadline 0 | same-line write chains, sub-word writes last, deadline 0 and 128 | 1942 | 285 | 149 / 154 / 299 / 150 |
| `top_rt_ecc_chain` deadline 128 | same-line write chains, sub-word writes last, deadline 0 and 128 | 2070 | 436 | 413 / 495 / 418 / 472 |
| `top_rt_ecc_evict_rmw` deadline 0 | ECC cache pressed between an RMW fill and its merged write, deadline 0 and 128 | 1942 | 370 | 397 / 384 / 396 / 361 |
| `top_rt_ecc_evict_rmw` deadline 128 | ECC cache pressed between an RMW fill and its merged write, deadline 0 and 128 | 2070 | 511 | 566 / 521 / 543 / 535 |
| `top_rt_ecc_evict_rmw_2r` deadline 0 | the same with two ranks | 1508 | 296 | 296 / 287 / 329 / 318 |
| `top_rt_ecc_evict_rmw_2r` deadline 128 | the same with two ranks | 1636 | 438 | 421 / 437 / 419 / 421 |
| `top_rt_ecc_fills_d0_4rd_575` | ECC fills from every other port, four reads, deadline 0, 575 MHz | 1980 | 346 | 343 / 332 / 366 / 343 |
| `top_rt_ecc_fills_mid_2rd_400` | the same with two reads, deadline 128, 400 MHz | 962 | 331 | 317 / 320 / 311 / 287 |
| `top_rt_two_due_chain` D1 | two due reads of one bank, D1 behind 24 older reads and one write of its line, deadline 0, 575 MHz | 1155 | 182 | 182 |
| `top_rt_two_due_chain` D2 | two due reads of one bank, D1 behind 24 older reads and one write of its line, deadline 0, 575 MHz | 1155 | 217 | 217 |
| `top_rt_two_due_write_chain` D1 | the same with a chain of 9 writes of the line | 1155 | 326 | 326 |
| `top_rt_two_due_write_chain` D2 | the same with a chain of 9 writes of the line | 1155 | 361 | 361 |
| `top_rt_due_hit_stream` D1 | the same while a best-effort port keeps reading the open row | 1155 | 186 | 186 |
| `top_rt_due_hit_stream` D2 | the same while a best-effort port keeps reading the open row | 1155 | 221 | 221 |
| `top_rt_ecc_inherit_lines` | late reads behind sub-word writes of distinct lines, then misses | 7108 | 425 | 419 / 427 / 488 / 349 |
| `top_rt_race_d0_ab_575_lim1` | deadline 0, reads and other ports in one bank, refresh limit 1, all-bank, 575 MHz | 285 | 235 | 235 / 235 / 235 / 235 |
| `top_rt_race_d0_pb_575_lim1` | the same with per-bank refresh | 204 | 151 | 151 / 155 / 153 / 153 |
| `top_rt_race_d8_pb_400` | deadline 8, one bank, per-bank, 400 MHz | 161 | 127 | 121 / 124 / 130 / 118 |

## Proofs

`make formal` runs the SymbiYosys jobs of `dv/formal` at one rank, four banks and four entries per queue.
Each property is also a concurrent assertion bound at the top level (`dv/sva`). The table gives the result,
depth and wall time of each job in a whole `.ci/run` on a clean clone, beside the regression and other work
on the same machine, so an idle machine takes less. The jobs `bmc`, `rt_bmc` and `rt_deep` of the scheduler
run on the `abc bmc3` engine over a flattened model, the two scheduler covers on `btormc`, the queue's proof
on smtbmc with bitwuzla, and the other jobs on smtbmc with yices.

| Job | What it proves | Result | Depth | Run time |
|---|---|---|---|---|
| `fv_bnk prove` | Every timing rule of the bank unit, for two free timing sets (fields 0 to 7) and a set change in self-refresh, over ACT, RD, WR, PRE, PREA, REFAB, REFPB, PDE, PDX, SRE and SRX | pass | k-induction, 5 | 56 s |
| `fv_bnk cover` | The commands and the set change are reachable | pass | 18 | 76 s |
| `fv_ref prove` | The postponement limit and the refresh interval with power-down and self-refresh on and idle times 1 to 4 | pass | unbounded | 46 s |
| `fv_ref cover` | Entry and exit of both power states with refreshes owed | pass | 42 | 158 s |
| `fv_txq prove` | Same-line hazard order of the queues (no read ready past an older write, no write past an older read or write of its line), every entry tracked | pass | k-induction, 2 (base case 10) | 156 s |
| `fv_txq cover` | Forwards, merges and holds are reachable | pass | 16 | 53 s |
| `fv_sch bmc` | Open-row progress of the scheduler with the bank unit | pass | bounded, 28 | 333 s |
| `fv_sch cover` | Picks after waits are reachable | pass | 24 | 162 s |
| `fv_sch rt_ref` | No refresh below the limit ahead of a read due for 3 cycles. On a settled controller, a refresh requested for an idle rank is offered within 4 cycles and a ready due read gets a command within 6 | pass | 16 | 299 s |
| `fv_sch rt_cover` | Two due reads, an urgent refresh, a due read that waited for a write and an RD after a 6-cycle wait are reachable | pass | 18 (last point reached in step 15) | 206 s |
| `fv_sch rt_bmc` | The real-time bound of `doc/design.rst` on a short timing set, whole for a read that falls due in step 4 | pass | bounded, 28 | 409 s |
| `fv_sch rt_deep` | The same bound to its longest form (all-bank refresh, a blocking write, a second due read) | fail, known issue | bounded, 35 (fails at step 28) | 889 s |

The run times are the wall times of the jobs in the `.ci/run` on commit b04bdba, eight at a time beside
the regression. The whole stage took 1,698 s of processor time. Every job has a deliberate test bug in
`dv/mutants/mutants.tsv` (rows M60 to M69, M102 to M105, M115, M132, M133 and M137), which `make mutants`
applies to a copy and runs against its job, and each is killed with a counterexample. `rt_deep` has none,
because it fails on the unmodified RTL. M136 and M138, on the column hold of a bank with a due miss, are
caught by phases due_col_hold and due_hold_rank of `unit_schbnk`. `rt_ref` catches M63 (no activate) and
M64 (a refresh below the limit allowed only while a read is due) through its two service rules. M62, first
aimed at `fv_sch bmc`, changes only the timing of the row pick and survives as a listed known issue. `fv_sch bmc` took 3,036 s on the smtbmc engine in the `.ci/run` before the engine change.

## Coverage and mutants

`make coverage` in the `.ci/run` on commit a68da37 read the Verilator leg of `make test` (321 passing
runs): 99.7% of the RTL's lines (4,932 of 4,947) and 99.0% of its branch arms (1,958 of 1,978) are hit, and
all 98 cover points of `dv/sva` (every event of the ECC cache's table, the write-back started by a refusal,
the inheriting write, the QoS park register, each state and error of the frequency switch, PDE, PDX, SRE
and SRX per rank, due, late and aged entries, the aged turns, the line hold, an empty token bucket, the
outstanding-read limit, the cap of eight line lookups full while a sub-word write waits, and the seven
counter categories) are hit. The testbench files and bound checkers are not counted for lines and branches
(`dv/coverage/testbench_off.vlt`); their cover points are. The one exclusion inside an RTL file, the
recovery arm of the sequencer's state register, is named in `dv/coverage/exclusions.txt` by the text of its
lines, and the report fails when that text is found in no place or in more than one.

The mutant table holds 146 rows, M02 to M179, each a deliberate test bug applied to a copy. The table only
grows: seven rows taken out in the past when their lines moved (M01, M07, M13, M15, M21, M26 and M29) are
back as M106 to M112 with their faults unchanged, and the fault of M44, whose input was removed, is back as
M113 on the line that now sets the same flag. `make mutants` runs every row, waived and known rows
included, the longest jobs first, and prints the counts. It fails on a survivor that is not listed as
known, on a row that is not run, and when more than two rows are waived. `doc/test_plan.rst` lists the
rows and how they were drawn.

In the `.ci/run` on commit a68da37, `make mutants` ran all 146 rows in 510 s of wall time and 3,318 s of
processor time. It killed 118 rows, among them M154, M156, M157, M159, M161, M162, M165, M166, M168, M169,
M171, M172, M174 and M175 (the owner mark, the aged-miss hold and the refresh mask of real-time
write-backs, through `unit_schbnk`, the flood cases, `top_ecc_rt_wb_refresh_pb`, `top_rt_wb_bar` and
`top_insert_age_rd`), M148 to M153 (the row pick's offer rule, through the offer checker in
`unit_schbnk`), M147 (the refresh urgency hidden from the row pick, through the refresh-limit check of
`top_rt_race_d0_pb_575_lim1`), M116 to M118 (the auto-precharge and distance-limit rules of the scheduler
bench's timing checker), M120 (the power-down exit wait, through the reads queued after a PDE in
`top_pwr_entry_race`), M124 (no write ages, through the bounds of `top_ecc_cap_subword`), M132 and M133
(the queue's hazard-order proof), M136 to M138 (the column hold of a bank with a due miss and the
stage-two drop of a stale ACT) and M88 (phase first_group of `unit_schbnk`). eqy proved M09, M20, M37,
M100 and M101 equivalent. M25 is waived, and M34, M62, M74, M91, M92, M96, M139, M141, M145, M146, M155,
M158, M160, M163, M164, M167, M170, M173 and M176 to M179 survive as listed known issues. A
row's failure counts as a kill only where the same seed, or the same proof, passes without the fault.

## Synthesis

`make synth` synthesizes the full-size design from `rtl/ard_ddrc_syn.f` for ASAP7 at the slow corner (SS
library, RVT cells) with one 1.739 ns clock. The queues and buffers map through `ard_ram_1r1w` to 16
register-file macros (`fakeregfile_128x64`), whose Liberty and LEF views are read in place from the
layout flow's ASAP7 platform (`FLOW_HOME`). The constraints are `syn/ard_ddrc.sdc`, and before placement
`syn/ard_ddrc_unplaced.sdc` also leaves out the recovery checks of the reset net, which has no buffer
tree yet, so only data pins are timed. The run prints the worst slack, the worst path of every unit, the
cell area and the macro count, and fails when a report is missing or cannot be read. `tools/README.rst`
describes the reports. The figures below are those of the last run, on commit 2106cd3.

| Figure (`make synth`) | Value |
|---|---|
| Worst setup slack, layout estimate of the synthesis tool | +12.0 ps |
| Worst setup slack, ideal clock and wires by fan-out | -79.4 ps (see known issues) |
| Cells, of which registers | 522,317, of which 83,972 |
| Cell area, macros included | 77,588 um2 |
| Register-file macros | 16 (4,403 um2) |
| Run time | 0.9 minutes as the run prints it, on four threads |

The worst path of each unit with an ideal clock, in ps: `u_seq` -79.4 (the guard of a repeated
initialization, from the registered recovery spans into the column distance), `u_sch` -71.3 (the queue's
allocated read index into the column picker's stage-one bank register), `u_axi` -50.6 (a read port's
return request into its line register), `u_txq` -43.6 (the ECC stage's frozen wait flag into the read
entries' busy flags), `u_qos` -32.6 (the write insert's port into its data register), `u_csr` -9.7 (a
timing field into the refresh window counter), `u_ecc` +15.1, `u_bnk` +35.9, and every other unit above
+190. The run on commit f7e3db0, before the aged-miss and write-back rules, gave -56.9 in `u_seq`, -36.7
in `u_axi`, -28.0 in `u_sch`, -21.5 in `u_qos` and -0.8 in `u_bnk`, and two runs during that change gave
-93.4 and -76.0 in `u_seq` and +9.8 and +5.2 in `u_sch`. Between these runs only the scheduler's logic
changed (the sequencer and the bank unit's loader now share a field function with logic proved equal), and
the `u_sch` path above does not pass through the changed logic, so the paths moved by the swing that the
last paragraph of this section describes. `u_seq` gave -54.0, -81.8, -103.3, -56.9, -93.4, -76.0 and
-79.4 ps on logic that has been the same since commit 199b414.

The synthesis rework changed the paths below. The figures before are from a `make synth` run on the RTL
before the rework (worst -28.1 ps) and, in parentheses, from the run before that one. The figures after are
the worst path that ends in the same registers in the rework's own run.

| Path | Before | After |
|---|---|---|
| `ard_axi_rport` R burst load, from the slot table into the running burst's line and fields | -28.1 | +35.4 (the port's worst, now the return-buffer bypass compare into the line register) |
| `ard_axi_rsplit` split accumulator into the AR FIFO | +180.1 (-101.0) | +130.2 |
| `ard_txq_ecc` busy flags of the entries (from the retry count of the waiting lookup in the run before) | +83.4 (-60.6) | +61.7 (from the scheduler's pass flags) |
| `ard_csr` APB address into a timing-set register | +115.5 (-54.3) | +432.0 |
| `ard_csr` APB read, address into the read registers | +217.1 | +81.0 |
| Write port's spare FIFO | +254.3 | +226.2 |
| Write port into the write buffer's byte masks | +7.9 | +4.4 |
| ECC cache lookup into the line valid flags (not reworked) | +32.2 | +2.4 |

The read port now loads its running burst at the last beat and whenever no burst runs, so only the ready
check chooses between the two picked records, and the error response is kept in the slot's split and ready
flags. The port FIFOs keep their head in a register of its own, so a pop selects only the head. The split
and the ECC lookup pick keep flags decided a cycle ahead, and the lookup pick's lowest-entry isolates use a
prefix OR. `ard_csr` takes a write's address, data and strobes in the setup phase and writes from those
registers in the access phase. In an intermediate run with only the read port changed, the timing-set path
showed -81.9 ps, which is the swing that the next paragraph describes.

Five more restructurings, each equivalent at the ports, were synthesized on top of this RTL and left out:
the round-robin pick isolated by prefix OR, the read port's slot fields written into every free slot, the
port FIFOs writing their free slot and empty head in every cycle, the write-buffer allocator's port pick
kept one-hot, and the owner of a freed line looked up as the free is registered. They were added one at a
time, and the last two were also tried alone. Each run shortened the path aimed at but moved another path
below zero, in this order: the read port's slot fill (-83.2 ps), an AR FIFO head from `s_arvalid`
(-52.1 ps), an allocator's port count (-45.9 ps and -63.8 ps), the lookup pick's rotation pointers
(-103.0 ps), and with the last two alone a write-buffer byte mask (-122.7 ps).

A run of the same design repeats its figures exactly, but the worst slack of a unit with an ideal clock
can change by more than 100 ps when only other units change, because the buffers that synthesis gives
to wide select nets differ. The table gives
the worst path that ends in each reworked unit, in ps, before the rework and in the runs after it.

| Endpoints | Before | After |
|---|---|---|
| `ard_axi_rport` (R burst load, line and slot registers) | -161.1 | -45.9, -4.3, -11.9, -150.5, -32.7, -6.6, -17.2 |
| `ard_axi_rport` with the running slot kept one-hot, the same-ID pairs kept in registers and the error flags read from the slot | -17.2 | +14.3, -5.1, -42.1, -28.1 (the last before this rework) |
| `ard_axi_rport` loaded while idle, with the ready check last and the error flags kept in the slot's split and ready flags | -28.1 | +35.4 (the current RTL) |
| `ard_csr_cnt` (refresh windows of the counters) | -1.1 | +88.4, +81.4, +38.0, +58.5, +87.2, +153.6, +157.5 |
| `ard_bnk` (activate timers) | -65.4 | +8.2, +11.1, -23.6, +31.1, +3.4, +31.1, -23.1, +10.1, +10.6, +14.9, +101.0, -12.5 (the last two before and after this rework, which changed no bank RTL) |
| `ard_sch_col` (column picker) with the final pick one-hot and the fields selected per group | -49.2 to +51.4, +29.5 | +105.7, +44.3 (both in stage one), +1.8 (stage one, from the read entries) |
| `ard_csr` (APB read, and table writes from `paddr`) with the group words registered apart | -139.1 to +88.6, +3.0 | +85.2, +85.8 (both table writes), +90.7 (counters) |

## Layout and equivalence

The full block is about 450,000 cells, which is past the 40,000-cell limit of the specification for one layout, so
`make pnr` takes it unit by unit. Each unit is synthesized alone from `rtl/ard_ddrc_syn.f`, laid out and routed
by the stock OpenROAD-flow-scripts for ASAP7 with `syn/pnr/config.mk` and `syn/pnr/ard_unit.sdc`, and its
routed netlist is then proved equal to the unit's RTL. Every unit shares the one config and SDC. The SDC puts
the 1.739 ns clock on `clk` with 50 ps of setup and 20 ps of hold uncertainty, and a unit without a clock pin
is timed from a virtual clock of the same period. Every other port gets a maximum delay of 500 ps for the
logic of the neighbouring unit, a little under a third of the period, and a minimum delay of 30 ps on inputs
and 10 ps on outputs for a register at the pin. Port delays count from the clock at one register of the
unit, because the neighbouring units hang on the same clock tree. Setup and hold are both timed at the slow
corner (WC, SS libraries) and the fast corner (BC, FF libraries), and the figures below are read from the
routed design with extracted wires. A unit passes when every signal net is routed, the router reports no
DRC violation, no setup or hold slack is negative at either corner and the equivalence proof holds.

`PNR_UNITS` chooses the units. One layout runs at a time on `PNR_CORES` cores (2), or `PNR_PARALLEL`
layouts run side by side, each on `PNR_CORES` cores. The nine unit instances below 40,000 cells are laid
out whole. `u_axi`, `u_txq`, `u_sch` and `u_ecc` are past the limit, so they are taken by their
submodules, each laid out alone. A submodule that its parent instantiates with parameters is synthesized
with the same values (`ard_sch_row:RANK=1`), and one layout stands for every instance with those values,
such as the eight port slices of `u_axi`. The run prints one line per unit and ends with
`N passed, N failed`. The logs stay in `build/pnr/<unit>`, and `tools/README.rst` describes the steps.

The logic of a parent outside its submodules (its own logic) is laid out as a unit of its own. The parent is
synthesized with the submodules as black boxes (`ard_sch:-ard_sch_col,...`), and the box instances are then
cut out of the netlist. A net that a submodule drives and the own logic reads becomes an input of the
layout, and a net that the own logic drives and a submodule reads becomes an output. The shared SDC gives
each new port the same 500 ps budgets as a unit boundary. Ports of the parent that only submodules use are
left out. For the equivalence proof the submodules are put back into a copy of the routed netlist, each pin
joined to the port cut from it, and that copy is proved equal to the parent's RTL with the same submodules
as black boxes, which are compared at their pins. The proof covers every routed cell of the own logic and
every connection between the parent's ports, its own logic and the submodule pins. The submodules are proved
in their own rows.

The top level's own logic (`PNR_TOP`, 396 cells of idle and ready terms and of the column tag, write source
and poison selects) is laid out the same way, with all 13 unit instances cut out. The own logic of
`ard_ecc_cache` reads the stored lines of its 16 `ard_ecc_cache_line` instances and has about 10,800 pins
for 14,500 cells, so `syn/pnr/config.mk` gives it a 20% core and pins on M4 and M6 at the sides and M5 and
M7 at the top and bottom. With the shared settings the pin placer refused it, because its pins needed a die
perimeter of 517 um and the die had 284 um. The own logic of `ard_txq` (877 pins for 296 cells) gets a fixed
30 um die, because the port buffers overfilled a die sized from its cells. The other parents use the shared
settings.

| Unit | Cells (an earlier `make synth`) | Submodules laid out | Own logic laid out |
|---|---|---|---|
| `u_axi` | 130,119 | `ard_axi_wport`, `ard_axi_rsplit` and `ard_axi_rport` (eight instances each), `ard_axi_wbuf`, `ard_axi_rbuf` | own logic of `ard_axi`, 61 cells |
| `u_txq` | 69,703 | `ard_txq_ins` (whole, with `ard_txq_dep` and both `ard_txq_free`), `ard_txq_free` (read queue, and write queue with `N=32,W=5`), `ard_txq_ecc`, `ard_txq_rq`, `ard_txq_wq`, `ard_txq_dep` | own logic of `ard_txq`, 296 cells |
| `u_sch` | 77,839 | `ard_sch_col`, `ard_sch_row` (`RANK=0` and `RANK=1`), `ard_sch_any2` (32 instances) | own logic of `ard_sch`, 30,286 cells |
| `u_ecc` | 81,982 | `ard_ecc_scrub`, `ard_ecc_chkq`, `ard_ecc_cache_line` (16 instances), `ard_ecc_cache_ent`, `ard_ecc_cache_wbb`, `ard_ecc_cache_look` | own logic of `ard_ecc_cache`, 14,498 cells, and of `ard_ecc`, 551 cells |
| `ard_ddrc` (top level) | | the 13 unit instances above | own logic of `ard_ddrc`, 396 cells |

The transaction queue is split into `ard_txq_rq` (read entries), `ard_txq_wq` (write entries),
`ard_txq_dep` (same-line compare and dependency state), `ard_txq_ins` (insert decisions, holding
`ard_txq_dep` and both `ard_txq_free`) and `ard_txq_hit`, each below 40,000 cells. The write entries'
byte masks and poison bits stay in `ard_txq_wq`, which flags the entries that a read needs whole and
those that a new write covers, so `ard_txq_ins` has 5,252 pins and is laid out whole. The stored check
bytes of the ECC cache, with their valid and dirty bits, are kept in one `ard_ecc_cache_line` per line,
which leaves 14,498 cells of own logic in `ard_ecc_cache`.

Cells are given as synthesized and as placed, with buffers, clock tree and tie cells but without fill and
tap cells. Slacks are in ps at 1.739 ns. Setup at the fast corner and hold at the slow corner were also
checked and are positive for every unit. Every row but six comes from one `make pnr PNR_CORES=1
PNR_PARALLEL=3` over the whole unit list on commit 2beaf4d, with the stock flow, run at a low priority beside
a `.ci/run` and `make synth` on the same machine, in about 20 minutes of wall time. The `u_seq` row comes from
`make pnr PNR_UNITS=u_seq` on commit 199b414, whose RTL differs from 2beaf4d only in `ard_seq`. The
`ard_sch_any2` row comes from `make pnr` on commit f7e3db0, whose RTL differs from 199b414 in the row picker
and in two modules (`ard_seq`, `ard_bnk_load`) that now share one field function with logic proved equal;
`make pnr PNR_UNITS="u_seq u_bnk"` on commit 7220567 gave the same figures for those two units. The rows of
`ard_sch_col` and both `ard_sch_row` come from `make pnr PNR_PARALLEL=2 PNR_CORES=1` over those rows on
commit ab77e82, whose RTL of those modules is the current one. The own logic of `ard_sch` comes from `make
pnr` of that row on commit 2106cd3, whose RTL is the current one. On commit 926c19b the same row missed
setup by 0.6 ps on a path from the bank events into the column picker's dependency input, and the refresh
event compare of 2106cd3 shortened it. The run times include
synthesis, the cut and the equivalence proof. No ECO or metal change was made, so no such script exists. A cell count in the own-logic rows leaves out the
black-box instances.

| Unit | Cells (synthesis / placed) | Routed | Router DRC | WNS setup, WC | TNS setup, WC | Worst hold, BC | Equivalence | Run time |
|---|---|---|---|---|---|---|---|---|
| `u_rst_sync` | 5 / 11 | yes | 0 | 1062.2 | 0.0 | 11.1 | pass | 0.8 min |
| `u_seq` | 2,493 / 3,243 | yes | 0 | 133.7 | 0.0 | 9.4 | pass | 1.0 min |
| `u_ref` | 688 / 834 | yes | 0 | 393.2 | 0.0 | 14.6 | pass | 0.8 min |
| `u_map` | 1,001 / 2,145 | yes | 0 | 76.4 | 0.0 | 19.3 | pass | 1.0 min |
| `u_phy` | 2,514 / 3,699 | yes | 0 | 605.6 | 0.0 | 10.5 | pass | 1.0 min |
| `u_dp` | 12,631 / 14,765 | yes | 0 | 237.1 | 0.0 | 10.1 | pass | 1.5 min |
| `u_bnk` | 23,621 / 27,139 | yes | 0 | 53.0 | 0.0 | 12.5 | pass | 3.1 min |
| `u_qos` | 34,605 / 41,582 | yes | 0 | 61.9 | 0.0 | 15.0 | pass | 3.4 min |
| `u_csr` | 21,925 / 25,632 | yes | 0 | 203.2 | 0.0 | 8.3 | pass | 2.4 min |
| `ard_axi_rsplit` | 2,086 / 2,397 | yes | 0 | 55.2 | 0.0 | 14.1 | pass | 1.1 min |
| `ard_axi_wport` | 4,170 / 4,850 | yes | 0 | 102.5 | 0.0 | 11.7 | pass | 1.2 min |
| `ard_axi_rport` | 7,894 / 9,337 | yes | 0 | 297.9 | 0.0 | 11.2 | pass | 1.4 min |
| `ard_axi_wbuf` | 8,563 / 11,297 | yes | 0 | 127.0 | 0.0 | 12.6 | pass | 2.0 min |
| `ard_axi_rbuf` | 13,759 / 16,894 | yes | 0 | 58.4 | 0.0 | 12.1 | pass | 2.8 min |
| `ard_axi:-ard_axi_wport,-ard_axi_rsplit,-ard_axi_rport,-ard_axi_wbuf,-ard_axi_rbuf` | 61 / 81 | yes | 0 | 943.8 | 0.0 | 12.8 | pass | 0.8 min |
| `ard_txq_free` | 245 / 321 | yes | 0 | 90.5 | 0.0 | 13.8 | pass | 0.8 min |
| `ard_txq_free:N=32,W=5` | 144 / 187 | yes | 0 | 555.3 | 0.0 | 13.4 | pass | 0.8 min |
| `ard_txq_ecc` | 17,596 / 23,074 | yes | 0 | 140.6 | 0.0 | 10.1 | pass | 2.3 min |
| `ard_txq_rq` | 19,428 / 26,915 | yes | 0 | 196.6 | 0.0 | 19.4 | pass | 2.0 min |
| `ard_txq_wq` | 23,554 / 31,358 | yes | 0 | 149.5 | 0.0 | 13.8 | pass | 2.5 min |
| `ard_txq_dep` | 20,576 / 27,207 | yes | 0 | 54.0 | 0.0 | 20.0 | pass | 2.3 min |
| `ard_txq_ins` | 22,089 / 29,586 | yes | 0 | 9.1 | 0.0 | 15.0 | pass | 2.8 min |
| `ard_txq:-ard_txq_ins,-ard_txq_rq,-ard_txq_wq,-ard_txq_ecc` | 296 / 1,173 | yes | 0 | 581.6 | 0.0 | 41.8 | pass | 0.9 min |
| `ard_sch_any2` | 178 / 307 | yes | 0 | 263.7 | 0.0 | 111.6 | pass | 0.7 min |
| `ard_sch_col` | 21,784 / 31,104 | yes | 0 | 126.8 | 0.0 | 13.3 | pass | 2.1 min |
| `ard_sch_row` | 23,585 / 29,440 | yes | 0 | 140.8 | 0.0 | 11.5 | pass | 2.3 min |
| `ard_sch_row:RANK=1` | 23,590 / 29,543 | yes | 0 | 168.1 | 0.0 | 11.3 | pass | 2.3 min |
| `ard_sch:-ard_sch_col,-ard_sch_row,-ard_sch_any2` | 37,489 / 45,857 | yes | 0 | 55.9 | 0.0 | 10.7 | pass | 2.2 min |
| `ard_ecc_scrub` | 678 / 954 | yes | 0 | 103.7 | 0.0 | 11.1 | pass | 0.7 min |
| `ard_ecc_chkq` | 10,760 / 11,536 | yes | 0 | 528.3 | 0.0 | 18.9 | pass | 1.3 min |
| `ard_ecc_cache_wbb` | 4,563 / 5,742 | yes | 0 | 577.9 | 0.0 | 9.8 | pass | 1.0 min |
| `ard_ecc_cache_ent` | 11,368 / 12,617 | yes | 0 | 127.5 | 0.0 | 13.6 | pass | 1.7 min |
| `ard_ecc_cache_look` | 1,916 / 3,646 | yes | 0 | 106.1 | 0.0 | 12.6 | pass | 1.0 min |
| `ard_ecc_cache_line` | 3,059 / 4,041 | yes | 0 | 292.5 | 0.0 | 22.7 | pass | 1.0 min |
| `ard_ecc_cache:-ard_ecc_cache_ent,-ard_ecc_cache_wbb,-ard_ecc_cache_look,-ard_ecc_cache_line` | 14,498 / 26,618 | yes | 0 | 172.3 | 0.0 | 11.5 | pass | 2.2 min |
| `ard_ecc:-ard_ecc_cache,-ard_ecc_chkq,-ard_ecc_scrub` | 551 / 952 | yes | 0 | 553.6 | 0.0 | 11.1 | pass | 0.8 min |
| `ard_ddrc:-ard_rst_sync,-ard_csr,-ard_seq,-ard_axi,-ard_map,-ard_qos,-ard_txq,-ard_sch,-ard_bnk,-ard_ref,-ard_phy,-ard_dp,-ard_ecc` | 396 / 1,014 | yes | 0 | 258.8 | 0.0 | 52.4 | pass | 0.9 min |

All 37 rows pass, so every cell of the design is in a row that is laid out. `ard_txq_ins` passes setup by
only 9.1 ps, on paths from its address inputs through to its outputs within the 500 ps port budgets.
`u_qos` has 34,605 cells from synthesis, below the limit, but 41,582 once placed with its buffers and
clock tree.

The two AXI buffers (`ard_axi_wbuf` and `ard_axi_rbuf`) are the only units with register-file macros,
eight each. The M4 pins of the macro lie along one edge, 24 nm from the macro's own M4 supply straps, and
its M4 obstruction begins 0.1 um in from that edge. Where a vertical M5 track crossed a pin, the router
entered the pin with a via from M5. The M4 pad of that via is wider than the pin, so it reached the
straps and the obstruction and left spacing, end-of-line and short faults there (1,120 in `ard_axi_rbuf`
on the present RTL, at four of its eight macros). Whether a macro was hit depended on where its pin
edge fell against the 48 nm grid of M5 tracks. For these two units `syn/pnr/config.mk` therefore runs
`syn/pnr/macro_pin_access.tcl` after the power grid. It puts an M5 routing obstruction over the pin
column of every macro, from 60 nm outside the pins to 100 nm inside the macro, so that every pin is
reached along M4 from outside the macro. With it both units route with no DRC violation. The 30% core,
10 um macro halo and cell rows 4 um from the macro edge are kept from earlier runs.

The layout of the top level itself, with the units placed together, has not been run.

## Gate-level simulation

`make gate` runs `top_smoke` and `top_ecc_smoke` on the synthesized netlist of `ard_ddrc` in place of the
RTL, with the standard-cell models of the ASAP7 platform in `FLOW_HOME` and the register-file macro model in
`dv/unit/lib`. It takes `build/synth/ard_ddrc.v` from `make synth`, and synthesizes again when a file under
`rtl/` or `syn/` is newer. No flop and no macro word gets a start value, and `+x_check` fails a case when any
control output (every AXI valid and ready, PREADY, PSLVERR, the interrupt, both command slot valids, the
write data valid and the PHY handshake requests) is unknown 16 cycles after reset. The bound checkers bind
into RTL internals, so they are left out of this build (`dv/tb/gate.f`). `GATE_CASES=...` runs other
top-level cases. It is not run in CI. The two default cases ran on the netlist of the `make synth` run on
commit 2106cd3, whose RTL is that of the current commit. The
three further cases ran with `GATE_CASES` on an earlier netlist, on the RTL before the scheduler's column
hold and stage-two check, and were not run again.

| Figure (`make gate`) | Value |
|---|---|
| `top_smoke`, seed 1 | pass, 569 checks, 7 s |
| `top_ecc_smoke`, seed 1 | pass, 571 checks, 9 s |
| Control outputs 16 cycles after reset, from unknown flops | all known (cycle 37 of both cases) |
| `top_rand_all`, `top_reset_mid`, `top_lat_idle` (seed 1, with `GATE_CASES`, earlier netlist) | pass, in 41 s, 25 s and 10 s |

The check of control outputs also runs on the RTL in `top_smoke` and `top_ecc_smoke` of `make test`, where
the simulator is four-state. It was shown able to fail on a copy of the netlist with the reset taken off
the sequencer's state flops.

## Release 1.0

Release 1.0 is not made, because the real-time bound is not proved (see the table) and sequential reads
with a stream per port miss the utilization target when port 0 is real-time, port 1 low-latency and refresh
is per bank (see the known issues). The checks of the requirements
were run on commit a68da37, whose RTL is the current one, except `make regress`, whose last run was on
earlier RTL, and the synthesis, layout, gate and model runs, whose commits the table names. The table gives each result and its commit.

| Check | Target | Result |
|---|---|---|
| Lint | `make lint` | pass on a68da37 (Verilator `-Wall` and slang, both builds) |
| Elaboration | `make elab` | pass on a68da37 (no latch, loop, undriven or multiply driven net) |
| Regression | `make test` | pass on a68da37: 503 runs, 0 failed, `top_cnt_idle_ref` and `top_util_seq_streams_qos_pb_k26` failed in both simulators, as listed |
| Full regression | `make regress` | not run on the current RTL; passed on 86d61d4 with 505 runs |
| Coverage | `make coverage` | pass on a68da37: 99.7% of lines, 99.0% of branch arms, 98 of 98 cover points |
| Proofs | `make formal` | on a68da37, 11 jobs pass; `fv_sch rt_deep` fails at step 28 as a listed known issue |
| Mutants | `make mutants` | pass on a68da37: 118 of 146 rows killed, 5 proved equivalent, 1 waived, 22 listed survivors |
| Protocol models | `make model` | 15 passed, 0 failed on 7220567 (run outside CI) |
| Synthesis and timing | `make synth` | on 2106cd3, layout estimate +12.0 ps; ideal clock -79.4 ps in `u_seq`, -71.3 ps in `u_sch`, -50.6 ps in `u_axi`, -43.6 ps in `u_txq`, -32.6 ps in `u_qos` and -9.7 ps in `u_csr` (missed, listed) |
| Layout and equivalence | `make pnr` | 37 of 37 rows pass on 2beaf4d (`u_seq` again on 199b414, `ard_sch_any2` on f7e3db0, `u_seq` and `u_bnk` again on 7220567, `ard_sch_col` and both `ard_sch_row` on ab77e82, the own logic of `ard_sch` on 2106cd3) at WC and BC, each with its routed netlist proved equal to its RTL |
| Gate level | `make gate` | on 2106cd3, `top_smoke` and `top_ecc_smoke` pass on the netlist, every control output known 16 cycles after reset from unknown flops |

The known-issues list below holds no case of wrong data returned without an error response and no
transaction that never completes. Every feature of the Features list is exercised by a top-level case, except
the hold register for scrub and initialization writes, which only the QoS unit bench checks. What keeps the
release back is the deadline proof: on the proof's short timing set, whose RAS and RC (1 and 2 cycles) are
shorter than the pick pipeline of a due read's RD, an urgent per-bank refresh closes a row just opened for a
due read, and the read pays a second precharge-activate past its bound. The design document's bound takes
the RD to come inside RAS, which holds at every operating point of the test plan, but the register ranges of
the specification allow the short set. Either the specification must limit RAS and RC, or the bound must
count the case, and that change needs a design review before its RTL.

## Known issues

| Item | Reason |
|---|---|
| Poisoned words and forwarding | A write entry with a poisoned word is never a forward source; a read of it waits for the write and gets SLVERR from the DRAM copy, rather than a forward with SLVERR |
| ECC line waits | A read refused an ECC cache line waits for a write-back, which the controller drains after ECC_CTRL.DRAIN_AFTER refusals, and refused lookups are served in rotation through one waiting lookup. The worst wait that the interface specification states (section "Waiting for a line") is finite but loose: 8,531,898 cycles from the AR handshake to the first beat for a best-effort read at 575 MHz with one rank and the reset values, far beyond the length of any case, so the checks against it in `top_ecc_rand`, `top_ecc_rand_words`, `top_cnt_rand_ecc` and on the other reads of `top_ecc_cap_subword` can only catch a hang. The measured worst waits are in `doc/design.rst` |
| Cap of eight writes (no wait of its own in the specification) | With ECC on, eight granted writes below the high watermark can fill the cap of eight line lookups, so a later sub-word write is not asked for its line until one of them issues. The aged-write turn bounds this (interface specification, section "Aging and outstanding reads"), but the specification states no wait of its own for a write kept back by the cap. `top_ecc_cap_subword` reaches the cap full while the sub-word write waits (cover point `c_lookup_cap_subword`, hit in 228 cycles of its Verilator run, and also hit by `top_ecc_lookup_cap`), and it holds the B of the sub-word write and the read of its line to S + F, the aging bound plus one ECC fill (35,818 cycles with the reset values at 575 MHz). `make test` of the case, seed 1, measured 12 cycles to the B and 644 cycles to the last beat of the read in both simulators. The bound is loose, so the case catches a fault that keeps the cap full until the read streams stop (M124, no write ages: 17,646 cycles), but not a delay of a few thousand cycles. `unit_txq_lookwait` covers the deadlock of a waiting write locked by a forward copy |
| Refresh share of the refresh-cause counter case (`top_cnt_idle_ref`) | Refresh is the largest idle cause of the window (24.0%), but the case also asks for a quarter of all cycles, which the window cannot reach while the first eight intervals are postponed to the limit |
| Timing before placement (`make synth`) | The layout estimate meets 1.739 ns (+12.0 ps on commit 2106cd3), and every unit meets it after layout at both corners (`make pnr`). With an ideal clock and wires by fan-out the run on commit 2106cd3 misses by -79.4 ps in `u_seq`, -71.3 ps in `u_sch`, -50.6 ps in `u_axi`, -43.6 ps in `u_txq`, -32.6 ps in `u_qos` and -9.7 ps in `u_csr` (section "Synthesis"). The `u_seq` path is the guard of a repeated initialization, which forms the longest distance of set 0 from the active timing set. It was pipelined twice (three register stages, then the six-way maximum split) and missed by -54.0, -81.8, -103.3, -56.9, -93.4, -76.0 and -79.4 ps, so it is listed with its best figure, -54.0 ps on commit f054833. The `u_sch` path, from the queue's allocated read index into the column picker's stage-one bank register, gave +9.8, +5.2 and -71.3 ps in the runs on commits ab77e82, 926c19b and 2106cd3, whose scheduler RTL differs only in the owner lock summary and the refresh event compare, neither on that path. It is listed with the figure of the current RTL and was not reworked. Its inputs change only when a timing set is loaded, and the guard is taken five cycles after the load. The best figure of the whole design was -12.5 ps, in the run on the RTL of the synthesis rework, where only `u_bnk` missed. A unit's worst path swings by 75 ps or more between runs when only other units change, because synthesis buffers the wide select nets differently (`u_sch` gave -5.8 and -106.4 ps on two commits with the same scheduler RTL). Each of the other named paths was reworked at least twice (the read split into the AR FIFO, the ECC lookup's retry count, the APB write, the R burst load, the bank timers), and the clock is still missed with an ideal clock, so the miss is listed with its best figure. The write buffer's byte masks and the ECC cache's line-valid flags would need a pipeline stage |
| Layout and equivalence (`make pnr`) | All 37 rows of one `make pnr` over the whole unit list on commit 2beaf4d, with `u_seq` laid out again on commit 199b414, `ard_sch_any2` on commit f7e3db0, `u_seq` and `u_bnk` on commit 7220567, `ard_sch_col` and both `ard_sch_row` on commit ab77e82 and the own logic of `ard_sch` on commit 2106cd3, pass: every net routed, no router DRC violation, no negative setup or hold slack at WC or BC and a passing equivalence proof, including the own logic of `ard_axi`, `ard_txq`, `ard_sch`, `ard_ecc_cache`, `ard_ecc` and the top level, which is laid out with its submodules cut out and proved with them stitched back as black boxes. `ard_txq_ins` passes setup by 9.1 ps. `u_qos` has 41,582 cells once placed, from 34,605 in synthesis. The unit constraints budget 500 ps at each side of a unit boundary, including the boundaries between a parent's own logic and its submodules, so a path that crosses two units is not timed as a whole, and the units have not been placed together as one top level |
| Formal real-time bound | `fv_sch rt_deep` (depth 35, `abc bmc3`) fails at step 28 in `make formal`, where it is listed as a known failure (769 s in the `.ci/run` on commit a68da37, as at step 28 on commit b04bdba, failing `a_due_read_bound`; it failed at step 29 before the row pick's offer rule, and the trace described below is that of the earlier run, the new one was not read). The two paths found before are closed: reads that are not due no longer take column commands on a bank with a due miss, which let hits in steps 9 to 18 push a due read's PRE out to step 21, and the second stage of the row pick no longer turns an ACT pick into a PRE of a bank that has just opened, which let two due reads of bank 0 close each other's row in a run by hand with a fixed 32-cycle bound (`doc/design.rst`, section "Real-time read bound"). The path left comes from the short timing set of the harness, whose RAS of 1 and RC of 2 cycles are shorter than the pick pipeline of a due read's RD. In the failing trace (per-bank refresh, idle-timer policy) a read fell due in step 4 as a miss, its own ACT issued in step 6, the per-bank refresh became urgent in step 7 and its PRE closed the new row in step 8, before the RD could pass the pick pipeline, so the read paid a second precharge-activate and issued its RD in step 28, against a bound of 23 (another read fell due in step 11). The design document counts one precharge-activate because the RD is taken to come inside the row's RAS, which holds at every operating point of the test plan. Runs by hand that also kept a row opened for a due entry from the urgent refresh and from the refresh's column hold for five cycles after its ACT failed at step 29 and step 30 by the same kind of path (the urgent refresh's PRE, offered while its bank still recovered, held the rank's row slot ahead of the due read's ACT). The bound term for a further due read of the same bank is now one precharge-activate plus that read's own additions (design review row 66). The testbench checker now adds that term (`top_rt_two_due_chain` and `top_rt_two_due_write_chain` pass against it); the harness still adds RAS + RPPB per other due read. The run with the fixed 32-cycle bound at depth 44 was not repeated |
| Formal proof sizes | The hazard-order proof of `ard_txq` is now unbounded (k-induction), but on at most four entries per queue, two lines, ECC off, no RMW fills, no bank events and a scheduler model that picks and issues ready entries. Its induction helpers describe harness state and are not checked at the top level. The timer proof of `ard_bnk` limits every timing field to 0 to 7 cycles (WDLAT 4 to 7), and its checker forgets a rank's bank history at SRE, so rules across self-refresh are checked through SR and XSR only. The refresh proof of `ard_ref` runs with one rank and intervals of 12 to 16 cycles, and assumes that urgent refreshes, picked refreshes and power-state exits are served within 3 cycles. The long-wait cover of `rt_cover` covers an RD after a wait of 6 cycles, not 16. The scheduler's bounded jobs run without the solver's check of the assumptions before each step, so contradictory assumptions would not be reported; M102 and M105 fail at steps 25 and 27, which shows that traces of that length exist |
| Insert wait with ECC on | The insert wait of a best-effort or low-latency read with ECC on (AGE + W_q + 16, interface specification, section "Waiting for a line") takes RMW fills and scrub reads to use at most 20 of the read entries freed within W_q. They wait at the same threshold as port reads, but their number is limited only by the write traffic and the scrub interval, so the design does not bound it (design review row 72) |
| Forward copies at the read insert | The read insert also waits while a forwardable read meets a forward copy in flight. The design document counts these cycles in the insert wait but gives no figure for them, and the front-end term of the real-time bound takes the read insert to be free |
| Lowered refresh limit | The interface specification does not say how soon the owed count must come within REF.LIMIT when the limit is lowered below a rank's count. The top-level refresh checker (`ard_ref_bound_sva`) arms each rank again once its count is within the new limit and sets no time limit for that |
| Sequential reads with a stream per port and QoS classes | Four ports that each read their own sequential 64 B lines from p x 2^26, with port 0 real-time, port 1 low-latency and per-bank refresh, keep the data bus busy in 84.2% of the window in both simulators, against the requirement's 85% (`top_util_seq_streams_qos_pb_k26`, `make test`, a listed known failure; seeds 2 and 3 and k = 20 gave the same in a run by hand). Each setting alone passes (88.6% and 87.8%). The controller's idle counters of a copy show the QoS classes adding about 1,200 cycles in which an entry with its row open waits for the pick, and per-bank refresh 500 to 900 cycles of refresh. The row pick's offer rule is the change that brought the reset-value streams from 73.0% to 94.5%; two further orders of the row pick were tried on copies against the reset-value and per-bank streams only (leaving out every lowest-class winner of the offered bank: 95.3% and 87.7%; keeping the offered entry out of stage two only: 89.6% and 86.0%), and none was measured on this case, so the miss is listed with its best figure. Most lowest-class ACT offers that are still refused fail on RRD or the bank's own ACT timer (see "Pick look-ahead") |
| Sequential reads with a stream per port on two ranks | `top_util_seq_streams_2r_k30` passes at 91.2%, where the RTL without the row pick's offer rule gave 92.6% in a run on a copy, and service splits by rank: the two ports of rank 1 finish about 1,575 bursts each and those of rank 0 about 1,075 (mean read latency 114 and 170 cycles), where the RTL without the rule gave 1,344 to 1,350 to each port |
| Open-row progress checker | The checker `a_due_read_progress` allows 512 cycles from a due read's first due, ready and row-hit cycle to its RD. That figure is the checker's own, not the bound of the design document, which is far larger when more than four due reads share a bank. It also starts on a hit flag that lags a PRE by one cycle and does not restart when the hit drops. `top_rt_hot_lines_s49` failed in Verilator on it on the RTL before the aged-miss hold (526 cycles, with fifteen due entries of one bank ahead), and with the limit raised on a copy no read exceeded the design's bound (worst 1,059 cycles from AR to last beat). On the current RTL the case passes in both simulators, so it is no longer listed as a known failure, but the checker's limit is unchanged |
| Due wait chain invariant | A miss that is not due may not close a row opened for an aged ready hit that has not issued, an aged miss holds its bank's other hits from column commands, and a write barred by a due read still counts as a ready hit of its bank. The design stays live because every entry of a due read's wait chain is itself due once it can issue (design review row 99). The scheduler bench models this chain, but no assertion checks the invariant. The bench's queue model also frees and refills an entry in the cycle of its issue report, one cycle earlier than the queue, which the early-refresh checker now allows for |
| Aging order across directions | The row pick key ranks the preferred direction above the age, and a low-latency entry ranks with the aged ones. While the row picks prefer writes (in write mode or at the high watermark) every aged or low-latency write miss of a bank gets its ACT ahead of an aged read miss of that bank, and while they prefer reads every such read miss goes ahead of an aged write miss. A write stream that keeps the write queue at its high watermark can therefore hold an aged read miss without a bound, and the interface specification (section "Aging and outstanding reads") states S and the write bound with this case left out (design review rows 100 and 110). No case drives it |
| Parts of the aged-miss and write-back rules without a case | The owner's exemption from the aged-miss column hold, the clearing of the owner mark when its row closes, the real-time write-back taken out of the column picker's blocker flags while a refresh holds or occupies its bank, its exclusion in the refresh's own issue cycle, and the per-bank refresh flag of a pair bank are in the RTL, but no case drives them and no assertion checks them (design review rows 104, 105, 114, 115 and 116). The flood cases run at 575 MHz only, the write-back cases do not run one rank with all-bank refresh, and the write-back's own wait after the refresh is not measured against its bound terms (rows 102, 111 and 112) |
| Silence behind a refreshed rank with ECC on | In `top_ecc_rt_wb_refresh_rfc237` (Verilator, seed 21, a run by hand) no command is placed on either rank for 236 cycles after rank 1's REFAB while a port write to rank 0 is queued, and the two-rank case at RFCAB 162 shows up to 161 cycles. This is within the rules if every queued write waits for an ECC line that only the write-backs to the refreshing rank free, but the testbench sees only the ports, and the design's state in that stretch was not read. The case's own silence limit (RFC plus the turn terms, 473 cycles there) passes |
| Repeated initialization | Every initialization after the first keeps the slots for G cycles after `phy_init_start` rises (166 at the test plan's set 0), also when the set does not change, and G is formed with BL32 whatever the burst length. The interface specification does not say when the controller stops admitting accesses after CTRL.INIT_START written without QUIESCE; `top_reinit_insert` shows accesses accepted from two cycles before to one cycle after the write held until after the mode-register table, and later ones served before `phy_init_start` rises |
| Auto-precharge in the device model | The device model closes a bank with auto-precharge from the auto-precharge command alone, not from every earlier RD or WR of the row as the interface specification states, so it would not flag an ACT that comes too early after an earlier WR's recovery in that case. The scheduler bench's checker does count every such command |
| Bounds of the hot-line cases | `top_rt_hot_lines` and `top_rt_wb_bar` hold each read to the design's bound plus the addition of one further read for each other read access in flight, because with eight real-time ports every read may be ahead. This catches a stall or a very long wait (bounds of about 12,700 to 180,000 cycles against worst waits of about 1,500), not a small overrun. Writes there have no bound of their own, so a write that never completes is caught by the cycle watchdog |
| Due hold through a lost ready flag | A due entry keeps its row from its first due and ready cycle until it issues. This relies on a due entry losing its ready flag only to a forward copy lock or the read hold after a PHY fault; a read slot refilled while due (ECC off, deadline 0) could keep the hold for a few cycles. This was reasoned, not tested |
| Refresh count through a frequency switch | The sequencer's SRE and SRX of a switch do not reach the refresh unit, so its internal count runs on while the ranks are in self-refresh for the handshake and restarts from zero at the exit. This is not seen at the slot interface, where the device model checks the owed count at every SRE |
| Aging order past 16,383 cycles | Wait counts saturate at 16,383 cycles, where aged entries tie and go by entry index, so the interface specification states the aging bounds only where the queue waits Q and Q_w are at most 16,383 cycles. With one rank and the reset values at 575 MHz Q is 10,501 cycles. With two ranks Q is 19,685 cycles, past the saturation, so no bound is given for a best-effort or low-latency read with two ranks at the reset values. A wider wait count was not built |
| Pick look-ahead | The bank unit's look-ahead bits lag the last issue by up to three cycles, so about 12% of picks with BL32 random traffic are dropped and picked again. In the four-stream traffic a probe of a copy counted 6,198 refused row offers of rank 0 against 9,455 issued in the 20,000-cycle window of `top_util_seq_streams_k26`, nearly all lowest-class ACTs refused on RRD or the bank's ACT timer. A refused lowest-class command loses its next two offers under the row pick's offer rule |
| Write data delay | ard_dp supports WDLAT from 4 to 17 cycles; a bound checker flags other values |
| Surviving mutants | M34, M62, M74, M91, M92, M96, M139, M141, M145, M146, M155, M158, M160, M163, M164, M167, M170, M173 and M176 to M179 survive their tests and have no tool's proof; M25 is waived, so two waivers are not used up. All but M62 and M146 are defaults, reset values or loads of fields that are reloaded before they are read. M62 lets a banned entry win the first-stage row pick of its group, which only delays the other entries of the group; phase ban_others of `unit_schbnk` caught it while a held blocking write banned the bank, and now takes its ban from a ready due miss, where no case measures that delay. M146 joins the write drain of an ECC write-back and that of a held port write with AND in place of OR, and no case, in a trial of four ECC-on cases as well as its own test, shows a wait that only one drain ends. eqy jobs for M74 (12,129 partitions) and M96 (one of 597 partitions open after 15 minutes) are kept in `dv/mutants/equiv` but do not close, and jobs for M91 and M92, which need the queue joined with the ECC cache or the QoS unit, did not finish. Of the rows on the aged-miss and write-back rules, M155 and M158 are believed equivalent from the queue's behaviour (an entry goes invalid only after its issue report, and the hit flag rises in the cycle the mark is kept for), and the others are test gaps: the aged-miss summary without its ready term, the hold without its owner or open-bank terms, the busy flag without its first-cycle guard, the pair bank of a REFPB, the refresh event cycle, the owner's exemption and the aged turns counted over held entries. Each row gives its reason in `dv/mutants/mutants.tsv` |
| Bank timing checker of the scheduler bench | `schbnk_timing_chk` now closes a bank after an auto-precharge no earlier than the RD-to-PRE or WR-to-PRE distance of every RD, WR or MWR of the row, so the recovery of an earlier WR without auto-precharge holds the next ACT, and it caps every minimum distance at 1,024 cycles (phases wr_recovery and dist_limit of `unit_schbnk`, mutants M116 to M118). The checker tests minimum distances only. Past the limit the bank unit holds the ACT after a RD with auto-precharge until 1,024 cycles after the RD, which phase dist_limit prints as 17 cycles later than the capped bound of the earlier WR and 11 cycles later than that of the ACT, and which the rules allow |
| Wake-up after a power-state entry | `top_pwr_entry_race` asserts both rows of the wake-up table of the interface specification. Reads that its probe of the queue marks as queued before the PDE or SRE keep 12 + XP or 12 + XSR + RCD. Reads whose AR handshake falls from 0 to 12 cycles after the entry on the slot interface keep 12 + 2 x XP (22) or 12 + SR + XSR + RCD (198), and took at most 17 and 190 cycles on seed 1 in both simulators. A read whose AR handshake comes up to XP or SR cycles before the entry is held only to the larger bound, because the ports do not show whether it was queued before the entry issued. Such reads took up to 19 cycles before a PDE and 192 before an SRE, which would break the smaller bound if they had been queued in time. The race-window reads of the self-refresh half met no SRE on the slot interface (their worst, 184 cycles, is a wait behind a REFAB), so only the later phase covers an issued SRE. The case runs one rank at set 0 only |
| Held scrub and initialization writes at the top level | The internal hold register for scrub and initialization writes is checked only by `unit_qos` and `unit_qos_hold`; no top-level case shows such a write held |
| Read bursts open per port | The interface specification (section "Requests and responses") gives the depths in front of the burst table: a running port takes at least eight AR transfers before `s_arready` falls and holds at most 12 bursts without their RLAST. `top_axi_long` (`make test`) saw up to 10 AR handshakes without their RLAST at one port and prints the figure without checking it against that limit |
| Verilator coverage exclusions | `dv/coverage/testbench_off.vlt` names the testbench and checker files exactly, because Verilator matches its file patterns before `../` is resolved, and a wildcard such as `dv/tb/*` also turned off every RTL line |
| Simulator fold of the top-level bench | The top-level bench keeps the simulator's fold. A run can leave the compile cache marked slow, after which its runs go unfolded; `dv/run_tests.py` then moves the bench's later runs to a cache of its own in plain form. Which runs leave the mark is not fixed per case |
