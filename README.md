# Pakokku-DBA

Upstream burst scheduler for the OLT of a 25.6 Gb/s TDM PON carrying mobile
fronthaul. It serves 256 ONUs and 1,024 allocations, places up to 512 grants in
each 125 us frame of 100,000 upstream words, and fires the burst-receiver
strobes on their words. Verilog-2005 RTL for a 533.33 MHz scheduler clock on
ASAP7, with a 200 MHz AXI4-Lite control port.

```text
                  +--------------------------------------------------------------+
 AXI4-Lite ------>| pk_csr  registers, flags, counters, shadow/active tables,    |--> irq
                  |         commit check, statistics window, discovery log       |
                  +--------------------------------------------------------------+
                        | tables, config, events
 frame strobe -> pk_tbase (words, lanes, frames, cutoff, deadline)
                        |
 reports ----> pk_rpt --ops--> pk_ctx <--> pk_dba --grants--> pk_plan --records--> pk_map --> grant map
 notices ----> pk_notice --pinned grants----------------------^   ^                  |  \
                  pk_range (ONU state, windows, EqD updates) ----+                  |   pk_stat
                      ^                                                        ring |     ^
                      | suspend, corrections                                        v     |
 PHY measurements --> pk_mon <--expected bursts-- pk_brx --> reset, lock window, profile  |
 energy detect  ----> pk_mon --received bursts---------------------------------------------+
```

## Features

- Report intake through a 512-entry FIFO with backpressure, validation by cause
  and a backlog estimate that subtracts the grants planned after the report's
  burst frame.
- Three DBA passes per frame from a rotating start (fixed and polling, assured,
  weighted surplus with an 18-bit share and 8-bit deficits), 512 grant records
  at most, run in about 4,000 cycles after the cutoff.
- One burst per ONU with guard, preamble and delimiter from four profiles,
  placed around pinned bursts and quiet windows, never across the frame end.
- A four-frame ring holding each map and the resolved strobe times, a map
  serializer with CRC-32, the deadline flag and the abort of late maps.
- Receiver reset, lock window and profile strobes fired in the cycle holding
  their word, with the lane, including leads into the previous frame.
- Time base locked to the frame strobe with flywheel, lock, missing-strobe and
  slip detection, and a coarse-time read that snapshots the fine time.
- Shadow and active SLA, ONU, profile and pinned-slot tables, a commit check
  with reason codes, the swap at a superframe start and copy-back.
- ONUs with a preset EqD brought into service through an EqD update record
  that retires only when its map is delivered.
- Discovery windows (periodic or on command) with a firmware-readable log of
  every delimiter, and ranging windows that set each ONU's EqD from its
  measured arrival without a divider, with retries and a failure flag.
- An arrival monitor that matches every delimiter to its burst, accumulates
  drift per ONU with hysteresis, corrects the EqD at a frame boundary,
  suspends an ONU outside its window or after a run of missing bursts, and
  counts unmatched delimiters and rogue energy.
- Advance notices stored by target frame and slot and turned into pinned
  grants at fixed offsets, with every miss counted by cause.
- Granted and received words per allocation in 48-bit saturating counters.
- Build options: NOTICE_EN, STAT_EN and ROGUE_EN remove the notice queue, the
  statistics and the rogue-energy counter (BUILD=min clears all three).

## Use

```sh
make lint BUILD=full            # Verilator -Wall, slang and Verible format
make elab BUILD=full            # Yosys: no latch, loop, undriven or multiply driven net
make test BUILD=full            # the CI list, ends with "N passed, N failed"
make test TEST=saturate_64 SEED=7
make test BUILD=min             # without the optional units
make test-long-both             # the long list, both builds
make formal                     # SymbiYosys proofs of the common cells and queues
make coverage                   # instrumented CI list, line, branch and cover point report
make mutants                    # the mutant table against its tests
make xcheck                     # start from X in Icarus, RTL
make synth                      # ASAP7 synthesis and timing at both corners
make gate                       # the netlist of make synth under strobe_short
make xcheck-gate                # start from X in Icarus, netlist of make synth
make pnr UNIT=pk_rpt            # layout of one unit (PNR_UNITS lists them all)
```

`bash .ci/run` runs lint and elab of both builds, the proofs (`make formal`),
the CI test list for both builds (`make test-both`), the start-from-X check of
the RTL (`make xcheck`) and the mutants (`make mutants`). Coverage, synthesis,
the gate-level checks and the layout run outside CI. The specification is
`doc/interface.rst`, the design as built is `doc/architecture.rst`, the test
plan is `doc/verification.rst`, and `sw/pk_regs.h` is the register header for
software.

## Measured results

Each figure names the make target that measured it and the revision of the
RTL it ran on. "Earlier RTL" is the revision before the monitor, history,
cutoff-hold, notice-ready and map-RAM changes listed in the design review
(V1 to V10). Figures of the current RTL were measured on this revision.

| Figure | Target | Measured | RTL | Make target |
|---|---|---|---|---|
| Payload with 64 saturated ONUs, 128 words overhead | at least 88% | 91.81% | earlier | `make test TEST=saturate_64 SEED=7` |
| Assured-rate error over 64 frames | within 1 word per frame | 0.000 words per frame short at worst | earlier | `make test TEST=saturate_64 SEED=7` |
| Surplus share against weight | within 2% | 0.01% at worst | earlier | `make test TEST=saturate_64 SEED=7` |
| Payload with 1,024 saturated allocations | | 91.80%, share error 0.01% | earlier | `make test TEST=share_1024 SEED=1` |
| Map for N+2 complete, 1,024 allocations, 512 grants | cycle 60,000 of frame N | frame cycle 54,660 | earlier | `make test TEST=map_deadline SEED=1` |
| Report at cycle 49,999 / 50,000 counts in N+2 | yes / no | 49,999 counts in N+2, 50,000 in N+3 | earlier | `make test TEST=map_deadline SEED=1` |
| Strobe error, leads across a frame boundary | 0 words | 0 words for every strobe (4,177 checked by the scoreboard, 92 of them in a neighbouring frame) | current | `make test TEST=strobe_cross SEED=1` |
| DBA run length, 1,024 backlogged allocations | | 3,924 to 3,970 cycles | earlier | `make test TEST=unit_dba SEED=1` |
| Strobe error with 32 ONUs ranged at spread delays and 8 drifting | 0 words | 0 words for every strobe (6,285 compared by the scoreboard over 175 maps), all 32 ONUs ranged by frame 112, 0 rogue words | current | `make test TEST=range_drift SEED=1` |
| Densest legal burst pattern, 64 one-word bursts per frame on the shortest profile the monitor rule admits | every delimiter matched, no rogue word | 4 frames, 256 delimiters, 0 unmatched, 0 rogue words, list peak 53 of 64 entries, 855 strobes on their words | current | `make test TEST=mon_dense SEED=1` |
| Misses of notices accepted before their cutoff and inside the horizon, notice port loaded in every cycle | 0 | 0 (other misses, all as the model predicts: late 8,007, beyond the horizon 7,888, no slot 15,879) | earlier | `make test TEST=notice_load SEED=1` |
| Worst setup slack of `clk` before placement, slow / fast corner | 0 ps or more | +106.9 ps / +769.9 ps | earlier | `make synth` |
| Worst hold slack of `clk` before placement, slow / fast corner | 0 ps or more | 0.0 ps / -1.7 ps (287 endpoints, flops and ports to macro pins) | earlier | `make synth` |
| Worst setup slack of `s_axil_aclk`, slow / fast corner | 0 ps or more | +1,624.7 ps / +1,755.6 ps | earlier | `make synth` |
| Worst hold slack of `s_axil_aclk`, slow / fast corner | 0 ps or more | +100.2 ps / +48.9 ps | earlier | `make synth` |
| Standard cells and macros | | 250,639 cells, 162 macros | earlier | `make synth` |
| Proofs of the common cells, queues and event rules | every proof closed | 8 of 8 unbounded proofs pass | current | `make formal` |
| Start from X, RTL in Icarus, every control output known after reset | | 20,000 clk cycles, pass | current | `make xcheck` |
| Start from X, netlist in Icarus | | 4,000 clk cycles, pass (run took 1,927 s) | earlier | `make xcheck-gate` |
| Line and branch coverage, unit tests of the CI list only | 90% | 99.5% of lines, 98.5% of branches, 44 of 44 cover points (without `pk_top.v` and `pk_notice_off.v`) | earlier | `COVERAGE=1 scripts/unit.sh` for each unit test, then `make coverage-report` |

The saturate_64 figures come from a passing run of `make test
TEST=saturate_64 SEED=7` with every unit connected (200 frames, 35,040 strobes
all on their words, 197 maps compared record by record with the reference
model, 0 errors).

The timing figures come from synthesis only, without placement or wires.
`make synth` was not repeated on the current RTL. Its two-corner figures come
from the STA step of `make synth` (`syn/sta.tcl` with the current SDC) on the
netlist of the earlier RTL. The `s_axil_aclk` slack includes the bound of
1,875 ps on every path between the two clocks.

### Layout

`make pnr` runs the stock OpenROAD flow on ASAP7 once per unit, with the unit
as the top, from `syn/config.mk` and `syn/constraint.sdc` (`make pnr
UNIT=pk_rpt` runs one unit into `build/pnr/<unit>`), and
`scripts/pnr_report.py` prints the table. The block has 250,639 cells. About
30,000 cells route in an hour on our machines and 60,000 need 18 GB, so the
block is not laid out whole. `PNR_UNITS` lists the nine units under 40,000
cells (pk_tbase, pk_rpt, pk_ctx, pk_stat, pk_notice, pk_map, pk_plan, pk_brx
and pk_dba). pk_mon, pk_range and pk_csr are checked by `make synth` only.
Each unit port becomes a pin and takes its port group's delays from the SDC
(500 ps maximum and 20 ps minimum against `clk`).

| Unit | Cells | Macros | Cell area (um2) | Utilization | WNS WC | WHS WC | WNS BC | WHS BC | DRC | Unrouted | Run time | Make target |
|---|---|---|---|---|---|---|---|---|---|---|---|---|
| pk_tbase | 1,479 | 0 | 182 | 45% | +554.1 ps | +5.9 ps | +728.3 ps | +15.2 ps | 0 | 0 | 63 min | `make pnr UNIT=pk_tbase` |

The layout of pk_rpt stopped in clock tree synthesis on hold repair, and the
other units have no finished layout yet (see the known issues).

### Gate-level checks

`make gate` builds the netlist of `make synth` with the ASAP7 cell models of
the PDK and the macro models of `rtl/common/macros` in Verilator and runs
strobe_short on it, with the reference model and scoreboard. Only the
invariant checker is bound, because the other checkers reach into units that
the flat netlist no longer has. `make xcheck` and `make xcheck-gate` run a
plain Verilog testbench in Icarus from X, with traffic on every port, and
check every valid, ready, strobe, irq and AXI response output in every cycle
after reset. `make xcheck` runs in CI.

### Cells per unit

From `make synth SYNTH_HIERARCHICAL=1`, which keeps the units apart (table
written by `scripts/synth_units.py`). That run was made on an RTL older than
the earlier RTL above, before the cutoff rule of pk_tbase and the notice
ready output changed. It
gives 261,377 cells and a worst `clk` slack of +211.6 ps, because the units
are not optimized across their boundaries.

| Unit | Standard cells | Flops | Cell area (um2) | Macros | Macro area (um2) |
|---|---|---|---|---|---|
| u_csr | 59,356 | 9,098 | 8,050 | 18 | 14,617 |
| u_map | 13,282 | 973 | 1,490 | 64 | 17,612 |
| u_stat | 9,229 | 1,354 | 1,203 | 28 | 7,705 |
| u_range | 50,215 | 7,603 | 6,849 | 7 | 1,734 |
| u_dba | 25,882 | 6,375 | 4,295 | 8 | 2,202 |
| u_ctx | 8,522 | 1,740 | 1,279 | 18 | 4,953 |
| u_mon | 42,925 | 6,569 | 5,910 | 0 | 0 |
| u_plan | 15,046 | 2,353 | 2,096 | 10 | 1,981 |
| u_brx | 19,846 | 3,554 | 2,767 | 0 | 0 |
| u_notice | 9,272 | 883 | 1,076 | 5 | 1,330 |
| u_rpt | 6,368 | 1,101 | 863 | 4 | 1,101 |
| u_tbase | 1,112 | 167 | 153 | 0 | 0 |
| top | 322 | 22 | 36 | 0 | 0 |
| total | 261,377 | 41,792 | 36,067 | 162 | 53,235 |

The same command on the revision before those three changes gave 329,649
cells and 54,520 flops. The commit check lost its two 1,024-bit bitmaps and
its sort, the range update queues and four other FIFOs moved into register
files, and pk_notice stopped carrying the slot fields through two stages.

### Worst clk paths

From `make synth` (flat) on the earlier RTL, slow corner, before placement.
The first two rows are the paths that the current RTL changed (V9 and V10 of
the design review). The worst path
reaches the read address of every tile of the map record RAM, so it fills the
whole list of ten worst endpoints. The table gives the worst path into each
of the five units (or ports) with the least slack.

| Slack | Cells | From | To |
|---|---|---|---|
| +106.9 ps | 16 | `_417528_`, a renamed flop (the hierarchical run places this path's start in the statistics event FIFO) | read address of the map record RAM |
| +202.7 ps | 23 | `u_tbase.fcyc_reg[0]` | `s_ntc_tready` |
| +271.7 ps | 29 | `u_range.u_upd.buf_count_reg[4]` | `u_range.queued_reg[232]` |
| +340.8 ps | 29 | `g_notice.u_notice.x_addr[5]` | write data of the notice store |
| +368.9 ps | 30 | `_417514_`, a renamed flop (the plan grant FIFO in the hierarchical run) | `u_plan.desc_last_reg[15]` |

### CI time

From one `bash .ci/run` on a clean clone with an empty HOME (later commits
change only documents), on a machine with
`nproc` 8 (Intel Xeon Processor @ 2.00GHz), beside two top-level test runs, a
layout and an eqy proof (load average about 15). The simulator build times
are those of each build's first step in the list run.

| Step | Make target | Wall time |
|---|---|---|
| Lint, both builds | `make lint BUILD=full`, `make lint BUILD=min` | 9 s and 9 s |
| Elaboration, both builds | `make elab BUILD=full`, `make elab BUILD=min` | 11 s and 9 s |
| Proofs (8), 2 jobs | `make formal FORMAL_JOBS=2` | 56 s |
| CI list of both builds (40 runs, 37 passed, 3 runs of the two listed failures reported), 8 jobs | `make test-both JOBS=8` | 891 s |
| Full and min simulator builds inside that run | `make test-both JOBS=8` | 251 s and 255 s (415 s and 394 s CPU) |
| Longest CI tests, full build | `make test-both JOBS=8` | surplus_capped 303 s, strobe_cross 291 s, poll_zero 284 s |
| Start from X, RTL | `make xcheck` | 97 s |
| Mutant table (42 rows) with its eqy proofs | `make mutants JOBS=8` | 1,196 s (34 killed, M11, M12, M16 and M21 proved equivalent, M15 and M70 waived, M42 and M71 open and listed) |
| Whole run | `bash .ci/run` | about 38 min, exit 0 |

The generated C++ of the full top-level build went from 63.1 MB to 28.7 MB
when the testbench moved its register accesses into one process per direction
and ended a failing test through one process.

## Known issues

See `doc/known_issues.rst`.
