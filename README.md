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
the CI test list for both builds instrumented for coverage (`make coverage`,
whose run decides the tests), the start-from-X check of the RTL (`make
xcheck`) and the mutants (`make mutants`). Synthesis, the gate-level checks
and the layout run outside CI. The specification is `doc/interface.rst`, the
design as built is `doc/architecture.rst`, the test plan is
`doc/verification.rst`, synthesis, layout and the reduced unit sizes are in
`doc/implementation.rst`, and `sw/pk_regs.h` is the register header for
software.

## Measured results

Each figure names the make target that measured it and the RTL it ran on, by
the rows of the design review (Findings from verification). "Before Vn" is
the RTL without Vn and the changes after it, and "of V16" is the RTL of V16
without any later change. "Current" is the RTL of this revision, with V17
to V20. The implementation notes (Revisions) list what each label holds. This
revision is not a release.

| Figure | Target | Measured | RTL | Make target |
|---|---|---|---|---|
| Payload with 64 saturated ONUs, 128 words overhead | at least 88% | 91.81% | current | `make test TEST=saturate_64 SEED=7` |
| Assured-rate error over 64 frames | within 1 word per frame | 0.000 words per frame short at worst | current | `make test TEST=saturate_64 SEED=7` |
| Surplus share against weight | within 2% | 0.01% at worst | current | `make test TEST=saturate_64 SEED=7` |
| Payload with 1,024 saturated allocations | | 91.80%, share error 0.01% | before V16 | `make test TEST=share_1024 SEED=1` |
| Map for N+2 complete, 1,024 allocations, 512 grants | cycle 60,000 of frame N | frame cycle 54,659 | current | `make test TEST=map_deadline SEED=1` |
| Report at cycle 49,999 / 50,000 counts in N+2 | yes / no | 49,999 counts in N+2, 50,000 in N+3 | current | `make test TEST=map_deadline SEED=1` |
| Strobe error, leads across a frame boundary | 0 words | 0 words for every strobe (4,177 checked by the scoreboard, 92 of them in a neighbouring frame) | of V16 | `make test TEST=strobe_cross SEED=1` |
| Strobe error with 32 ONUs ranged at spread delays and 8 drifting | 0 words | 0 words for every strobe (6,285 compared by the scoreboard over 175 maps), all 32 ONUs ranged by frame 112, 0 rogue words | current | `make test TEST=range_drift SEED=1` |
| DBA run length, 1,024 backlogged allocations | | 3,924 to 3,970 cycles | before V11 | `make test TEST=unit_dba SEED=1` |
| Densest legal burst pattern, 64 one-word bursts per frame on the shortest profile the monitor rule admits | every delimiter matched, no rogue word | 4 frames, 256 delimiters, 0 unmatched, 0 rogue words, list peak 53 of 64 entries, 855 strobes on their words | before V16 | `make test TEST=mon_dense SEED=1` |
| Misses of notices accepted before their cutoff and inside the horizon, notice port loaded in every cycle | 0 | 0 (other misses, all as the model predicts: late 8,007, beyond the horizon 7,888, no slot 15,879) | current | `make test TEST=notice_load SEED=1` |
| Long list, both builds | every run passes | 50 of 50 passed in 3,190 s | before V16 | `make test-long-both JOBS=2` |
| Line and branch coverage, CI list of both builds | 90% | 99.9% of lines (3,867 of 3,872), 99.6% of branches (4,694 of 4,712), every file at 90% or more, 50 of 50 cover points | current | `make coverage JOBS=8` |
| Mutants | 30 faults, at most two waived | 51 rows, 41 killed, 10 proved equivalent, none waived or open | current | `make mutants JOBS=8` |
| Proofs of the common cells, queues and event rules | every proof closed | 10 of 10 pass | current | `make formal FORMAL_JOBS=2` |
| Whole CI run | half an hour | about 2,080 s (35 min) in two parts (the first stopped at four cover points missing from the test plan, since added), beside a synthesis, long tests and layouts, missed | current | `bash .ci/run` |
| Worst setup slack of `clk` before placement, slow / fast corner | 0 ps or more | +103.4 ps / +896.6 ps | current | `make synth` |
| Worst hold slack of `clk` before placement, slow / fast corner | 0 ps or more | 0.0 ps / -2.3 ps, missed at the fast corner (flops straight to register-file write pins, left to the hold repair of the layout) | current | `make synth` |
| Worst setup slack of `s_axil_aclk`, slow / fast corner | 0 ps or more | +1,622.5 ps / +1,754.6 ps | current | `make synth` |
| Worst hold slack of `s_axil_aclk`, slow / fast corner | 0 ps or more | +100.2 ps / +48.9 ps | current | `make synth` |
| Standard cells and macros | | 283,164 cells (45,216 flops), 172 macros, 92,782 um2 (38,755 um2 of cells) | current | `make synth` |
| Unit layouts routed, 0 DRC, no negative slack at WC and BC | every unit | 8 units at full size and the reduced pk_range and pk_mon pass, missed for pk_map and the reduced pk_csr, which have no finished layout | per unit, see the implementation notes | `make pnr UNIT=<unit>` |
| Netlist under strobe_short in Verilator, every record and strobe against the model | 0 errors | pass: 18 maps, 242 records, 194 strobes compared, 0 errors, 144 receiver strobes all on their words | before V11 | `make gate` |
| Start from X, RTL in Icarus, every control output known after reset | | 20,000 clk cycles, pass | current | `make xcheck` |
| Start from X, netlist in Icarus | | 4,000 clk and 1,499 `s_axil_aclk` cycles, pass | before V14 | `make xcheck-gate` |

The saturate_64 figures come from a passing run with every unit connected
(200 frames, 35,040 strobes all on their words, 197 maps compared record by
record with the reference model, 0 errors). report_return, in the long list,
takes ONU 0 out of service for exactly 9, 17 and 100 frames and compares all
15 estimates on its return with the model. The coverage figures are the lcov
counts of `verilator_coverage --write-info` over one instrumented run of the
CI list of both builds (48 passed, 0 failed), after the exclusions of
`dv/coverage_exclusions.txt`. The timing figures come from synthesis only,
without placement or wires, and the `s_axil_aclk` slack includes the bound
of 1,875 ps on every path between the two clocks.

## Known issues

Targets missed, checks not yet run, verification gaps and weaknesses are
listed in `doc/known_issues.rst`.
