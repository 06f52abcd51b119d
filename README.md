# Pakokku-DBA

Upstream burst scheduler for the OLT of a 25.6 Gb/s TDM PON carrying mobile
fronthaul. It serves 256 ONUs and 1,024 allocations, places up to 512 grants in
each 125 us frame of 100,000 upstream words, and fires the burst-receiver
strobes on their words. Verilog-2005 RTL for a 533.33 MHz scheduler clock on
ASAP7, with a 200 MHz AXI4-Lite control port.

Version 1.0 (VERSION register 0x00010000).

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
  weighted surplus with 18 fraction bits in the share and 8 in the deficits),
  512 grant records at most, run in about 4,660 cycles after the cutoff with
  1,024 backlogged allocations.
- One burst per ONU with guard, preamble and delimiter from four profiles,
  split around pinned bursts and quiet windows, never across the frame end.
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
make formal                     # SymbiYosys proofs of the common cells, queues and event rules
make coverage                   # instrumented CI list, line, branch and cover point report
make mutants                    # the mutant table against its tests
make xcheck                     # start from X in Icarus, RTL
make synth                      # ASAP7 synthesis and timing at both corners
make gate                       # the netlist of make synth under strobe_short
make xcheck-gate                # start from X in Icarus, netlist of make synth
make pnr UNIT=pk_rpt            # layout of one unit (PNR_UNITS lists them all)
```

`bash .ci/run` runs lint and elab of both builds, the proofs, the CI test
list of both builds instrumented for coverage (whose run decides the tests),
the start-from-X check of the RTL and the mutants. Synthesis, the gate-level
checks and the layouts run outside CI. The specification is
`doc/interface.rst`, the design as built `doc/architecture.rst`, the test
plan `doc/verification.rst`, and synthesis, layout and the reduced unit
sizes are in `doc/implementation.rst`. `sw/pk_regs.h` is the register header
for software.

## Measured results

Every figure names the make target that measured it, and every figure is
of the RTL of this revision.
Synthesis and layout figures per unit are in `doc/implementation.rst`.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Payload with 64 saturated ONUs, 128 words overhead | at least 88% | 91.81% | `make test TEST=saturate_64 SEED=7` |
| Assured-rate error over 64 frames | within 1 word per frame | 0.000 words per frame short at worst | `make test TEST=saturate_64 SEED=7` |
| Surplus share against weight | within 2% | 0.01% at worst | `make test TEST=saturate_64 SEED=7` |
| Payload with 1,024 saturated allocations | | 91.80%, share error 0.01% | `make test-long-both JOBS=3` (share_1024) |
| Map for N+2 complete, 1,024 allocations, 512 grants | cycle 60,000 of frame N | frame cycle 54,656 | `make test TEST=map_deadline` |
| Report at cycle 49,999 / 50,000 counts in N+2 | yes / no | 49,999 counts in N+2, 50,000 in N+3 | `make test TEST=map_deadline` |
| Strobe error with 32 ONUs ranged at spread delays and 8 drifting | 0 words | 0 words for every strobe (6,285 compared over 175 maps) | `make test TEST=range_drift` |
| Strobe error, leads across a frame boundary | 0 words | 0 words for every strobe (4,177 compared over 55 maps) | `make test` (strobe_cross) |
| Densest legal burst pattern on the shortest profile the monitor rule admits | every delimiter matched, no rogue word | 0 unmatched, 0 rogue words, 855 strobes on their words | `make test-long-both JOBS=3` (mon_dense) |
| Misses of notices accepted before their cutoff and inside the horizon, notice port loaded in every cycle | 0 | 0 (799,616 notices, of which 767,842 in time) | `make test TEST=notice_load` |
| CI list | every test passes | 56 of 56 passed, both builds | `make coverage JOBS=8` (in `bash .ci/run`) |
| Long list, both builds | every run passes | not run whole on this revision (known issues). The new tests run_enable_swap, run_tables_swap and run_kept_swap and cutoff_swap passed on its RTL, each on its own in the full build. The last whole run, on the revision before, passed 78 of 78 | `make test-long-both JOBS=3` |
| Line and branch coverage, CI list of both builds | 90% | 99.9% of lines (3,980 of 3,985), 99.7% of branches (4,848 of 4,864), 50 of 50 cover points | `make coverage JOBS=8` (in `bash .ci/run`) |
| Mutants | 30 faults, at most two waived | 52 rows: 43 killed, 9 proved equivalent, none waived or open | `make mutants JOBS=8` (in `bash .ci/run`) |
| Proofs of the common cells, queues and event rules | every proof closed | 10 of 10 pass | `make formal FORMAL_JOBS=2` (in `bash .ci/run`) |
| Start from X, RTL in Icarus, every control output known after reset | | 20,000 `clk` and 7,499 `s_axil_aclk` cycles, pass | `make xcheck` (in `bash .ci/run`) |
| Whole CI run, clean clone, empty HOME, 8 cores | half an hour | 3,895 s (64 min 55 s), missed (known issues), with `make gate` beside it in its first 29 min. Lint, elab and the instrumented CI list took 2,189 s against the ten minutes aimed at for them | `bash .ci/run` |
| Worst setup slack of `clk` before placement, slow / fast corner | 0 ps or more | +186.2 ps / +896.7 ps | `make synth` |
| Worst hold slack of `clk` before placement, slow / fast corner | | 0.0 ps / -2.3 ps on 80 register-file pins, which the unit layouts repair | `make synth` |
| Worst setup / hold slack of `s_axil_aclk`, slow corner | 0 ps or more | +1,624.7 ps / +100.2 ps | `make synth` |
| Worst setup / hold slack of `s_axil_aclk`, fast corner | 0 ps or more | +1,755.6 ps / +48.9 ps | `make synth` |
| Standard cells and macros | | 289,686 cells (46,734 flops), 116 macros, 98,184 um2 (39,734 um2 of cells) | `make synth` |
| Netlist under a top-level test | passes | strobe_short passes on the netlist of `make synth`, 144 strobes on their words, 18 maps and 242 records, 0 scoreboard errors | `make gate` |
| Netlist started from X in Icarus | every control output known after reset | 4,000 `clk` and 1,499 `s_axil_aclk` cycles after reset, every control output known, pass | `make xcheck-gate` |
| Unit layouts: every net routed, 0 DRC, no negative slack at WC and BC | every unit | 10 of the 12 units laid out on the RTL of this revision, pk_rpt among them, meet it. pk_csr and pk_map meet it only in their layouts of commit 50c94cb, because their layouts of this RTL did not finish (known issues). pk_range, pk_mon and pk_csr at the reduced sizes of the implementation notes. Worst setup slack +20.9 ps (pk_map of 50c94cb, WC), worst hold slack +3.7 ps (pk_ctx, WC) | `make pnr UNIT=<unit>` |

## Known issues

Missed targets, checks not run, verification gaps and weaknesses are listed
in `doc/known_issues.rst`.
