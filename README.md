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
whose run decides the tests), the start-from-X check of
the RTL (`make xcheck`) and the mutants (`make mutants`). Synthesis,
the gate-level checks and the layout run outside CI. The specification is
`doc/interface.rst`, the design as built is `doc/architecture.rst`, the test
plan is `doc/verification.rst`, and `sw/pk_regs.h` is the register header for
software.

## Measured results

Each figure names the make target that measured it and the revision of the
RTL it ran on. "Earlier RTL" is the revision before the monitor, history,
cutoff-hold, notice-ready and map-RAM changes listed in the design review
(V1 to V10). "Previous RTL" has those changes but not yet the start map of the
commit check that keeps the longest block at a shared FIRST (V7), which
changes only the commit check. Rows marked "before V11" were measured on the
RTL with that start map but before the swap-hold deadline rule, the swap
marks of pk_rpt and the rogue start margin (V11 to V13), the monitor's
register files and the file splits. Rows marked "before V14" ran on the RTL
with all of those but before the moved bits of pk_rpt that keep the history of
allocations a swap leaves in place (V14), the window search fix of pk_range
and the pinned-slot option of pk_csr. At full size the window search is the
same logic as before (a Yosys equivalence check), and the slot option leaves
the full build's logic as it was (see the known issues for how far that was
checked). Rows marked "before V15" ran on the RTL with all of those but
before pk_rpt kept a cutoff that comes during a run (V15), which changes
pk_rpt, pk_plan and the cutoff that pk_dba takes. Rows marked "before V16"
ran on the RTL with V15 but before the strobes of the realign cycle were
registered (V16), which changes only pk_brx, pk_tbase and their wiring in
pk_top. "Current" is this revision. Only the runs named under "Current RTL"
below ran on it.

| Figure | Target | Measured | RTL | Make target |
|---|---|---|---|---|
| Payload with 64 saturated ONUs, 128 words overhead | at least 88% | 91.81% | before V16 | `make test TEST=saturate_64 SEED=7` |
| Assured-rate error over 64 frames | within 1 word per frame | 0.000 words per frame short at worst | before V16 | `make test TEST=saturate_64 SEED=7` |
| Surplus share against weight | within 2% | 0.01% at worst | before V16 | `make test TEST=saturate_64 SEED=7` |
| Payload with 1,024 saturated allocations | | 91.80%, share error 0.01% | before V16 | `make test TEST=share_1024 SEED=1` |
| Map for N+2 complete, 1,024 allocations, 512 grants | cycle 60,000 of frame N | frame cycle 54,660 | before V16 | `make test TEST=map_deadline SEED=1` |
| Report at cycle 49,999 / 50,000 counts in N+2 | yes / no | 49,999 counts in N+2, 50,000 in N+3 | before V16 | `make test TEST=map_deadline SEED=1` |
| Strobe error, leads across a frame boundary | 0 words | 0 words for every strobe (4,177 checked by the scoreboard, 92 of them in a neighbouring frame) | current | `make test TEST=strobe_cross SEED=1` |
| DBA run length, 1,024 backlogged allocations | | 3,924 to 3,970 cycles | before V11 | `make test TEST=unit_dba SEED=1` |
| Strobe error with 32 ONUs ranged at spread delays and 8 drifting | 0 words | 0 words for every strobe (6,285 compared by the scoreboard over 175 maps), all 32 ONUs ranged by frame 112, 0 rogue words | current | `make test TEST=range_drift SEED=1` |
| Densest legal burst pattern, 64 one-word bursts per frame on the shortest profile the monitor rule admits | every delimiter matched, no rogue word | 4 frames, 256 delimiters, 0 unmatched, 0 rogue words, list peak 53 of 64 entries, 855 strobes on their words | before V16 | `make test TEST=mon_dense SEED=1` |
| Misses of notices accepted before their cutoff and inside the horizon, notice port loaded in every cycle | 0 | 0 (other misses, all as the model predicts: late 8,007, beyond the horizon 7,888, no slot 15,879) | before V16 | `make test TEST=notice_load SEED=1` |
| Worst setup slack of `clk` before placement, slow / fast corner | 0 ps or more | +149.1 ps / +896.7 ps | current | `make synth` |
| Worst hold slack of `clk` before placement, slow / fast corner | 0 ps or more | 0.0 ps / -2.3 ps (flops straight to register-file write pins) | current | `make synth` |
| Worst setup slack of `s_axil_aclk`, slow / fast corner | 0 ps or more | +1,624.7 ps / +1,755.6 ps | current | `make synth` |
| Worst hold slack of `s_axil_aclk`, slow / fast corner | 0 ps or more | +100.2 ps / +48.9 ps | current | `make synth` |
| Standard cells and macros | | 293,046 cells (46,938 flops), 167 macros, 93,784 um2 (40,023 um2 of cells) | current | `make synth` |
| Proofs of the common cells, queues and event rules | every proof closed | 10 of 10 unbounded proofs pass (93 s, 2 jobs) | before V11 | `make formal` |
| Start from X, RTL in Icarus, every control output known after reset | | 20,000 clk cycles, pass | before V11 | `make xcheck` |
| Netlist under strobe_short in Verilator, every record and strobe against the model | 0 errors | pass: 18 maps, 242 records, 194 strobes compared, 0 errors, 144 receiver strobes all on their words (build 875 s, run 976 s, 4.7 GB) | before V11 | `make gate` |
| Start from X, netlist in Icarus | | 4,000 clk and 1,499 `s_axil_aclk` cycles, pass (build 48 s, run 493 s) | before V14 | `make xcheck-gate` |
| Line and branch coverage, CI list of both builds, unit and top-level tests | 90% | 99.7% of lines (3,753 of 3,766), 99.4% of branches (4,547 of 4,576), every file at 90% or more, 45 of 45 cover points | current | `make coverage JOBS=8` |

The saturate_64 figures come from a passing run with seed 7 (below), with
every unit connected (200 frames, 35,040 strobes all on their words, 197 maps
compared record by record with the reference model, 0 errors).

The coverage figures are the lcov counts of `verilator_coverage --write-info`
over one instrumented run of the CI list of both builds on the current RTL,
inside a clean-clone `bash .ci/run` (`make coverage JOBS=8`, 46 passed and
the listed failure unit_brx_passed, 1,216 s beside three layouts). lcov selects the RTL files and gives the totals, after a short
filter applies the exclusions of `dv/coverage_exclusions.txt`. The trace
counts every point of a line that holds more than one as a branch, including
a point that two builds share, so its branch count is about three times
Verilator's own. It also marks the line of an `if` as hit when only the
`else` arm runs. An earlier count of Verilator's branch points alone gave
98.9% of branches (1,395 of 1,410) on an earlier revision.

The long list (`make test-long-both JOBS=2`) passed 50 of 50 runs of both
builds on the RTL before V16 in 3,190 s, at a load of 6 to 14 on 8 cores
beside two layouts, a synthesis and unit simulations, at the lowest priority
(`nice`). Its longest runs were saturate_64 (1,067 s) and range_drift (893 s).
The rows above that name a long test and are marked "before V16" come from
this run and print the same figures as the run before V15. report_return takes
ONU 0 out of service for exactly 9, 17 and 100 frames and compares all 15
estimates on its return with the model. On the current RTL range_drift,
mon_dense and strobe_realign ran in the full build and the CI list in both
builds (Current RTL). strobe_cross belongs to the CI list.

The timing figures come from synthesis only, without placement or wires, from
one run of `make synth` (flat, `syn/sta.tcl` at both corners) on the current
RTL, which took 11 minutes at a load of about 8 on 8 cores beside two layouts
and simulations. The same command gave +185.5 ps setup at the slow corner on
the RTL before V15, and the worst path moved into the CRC of pk_map. The `s_axil_aclk` slack includes the bound of
1,875 ps on every path between the two clocks. The block grew from 250,639
cells on the earlier RTL to 308,372 before V11, mostly in pk_mon, whose
expected-burst list and event queues doubled (V1 and V3 of the design
review). The monitor's register files for its list payload, decision times
and op and suspension queues brought it down to 272,851 cells before V14, and
the moved bits of pk_rpt and the moved-block vectors of pk_csr (V14) add
16,940 cells and 2,590 flops. The same command before V14 gave +161.6 ps
setup at the slow corner, and before V11 +236.7 ps setup and -1.7 ps hold at
the fast corner on 99 endpoints.

### Current RTL

On the revision that adds the moved bits (V14) we ran `make lint` and
`make elab` of both builds, the CI list of both builds (`make test-both
JOBS=3`, 43 of 43 passed in 1,243 s beside a layout), swap_keep in both
builds, swap_deadline in the min build, the mutants whose lines changed (M05
and M06 in pk_rpt, M22 in pk_csr_table and M24 in pk_csr_config, all killed,
`scripts/mutant_run.sh` with their ids), `make xcheck` and `make coverage`
(row above). swap_keep failed in both builds on the RTL before V14 (61
errors, every kept allocation granted its backlog a second time at map 26)
and passes on this one. The long list, `make formal`, the whole mutant table,
synthesis and the gate-level checks have not run on it.

The revision that keeps a cutoff arriving during a run (V15) changes pk_rpt,
pk_plan and the wiring of pk_top. On it we ran a clean-clone `bash .ci/run`
(CI time below), the long list of both builds (above), and the layouts of
pk_rpt and the reduced pk_range and pk_mon (Layout).

The revision that registers the strobes of the realign cycle (V16) changes
pk_brx, pk_tbase and the wiring of pk_top, and is the current RTL. On it we
ran `make lint` and `make elab` of both builds, the CI list of both builds
(`make test-both JOBS=2`, 45 of 45 passed in 780 s), range_drift, mon_dense
and strobe_realign in the full build, unit_brx, unit_brx_edge, unit_tbase,
the proof of pk_brx_queue, the mutants of pk_brx and pk_tbase (M18, M19, M20
and M72, all killed), `make synth`, the layouts of pk_tbase, pk_brx and
pk_plan, and a clean-clone `bash .ci/run` (CI time below). realign_backlog and the new checks of
realign_busy ran alone on the RTL before V16.

The revision that puts the moved bits of pk_rpt into two register-file tiles
changes pk_rpt and the RAM wrappers, with the same timing at every port. On
it we ran `make lint` and `make elab` of both builds, unit_common, unit_rpt,
unit_csr, smoke, swap_keep and swap_move in both builds, `make xcheck`, the
tasks ram, ram_deep and ram_cover of the FIFO proof, the mutants M05 and M06
of pk_rpt and the synthesis step of the flow on pk_rpt alone (Cells per
unit). The CI list as a whole, `make synth` and the layout of pk_rpt have
not run on it.

### Layout

`make pnr` runs the stock OpenROAD flow on ASAP7 once per unit, with the unit
as the top, from `syn/config.mk` and `syn/constraint.sdc` (`make pnr
UNIT=pk_rpt` runs one unit into `build/pnr/<unit>`), and
`scripts/pnr_report.py` prints the table. The block has 289,791 cells (`make
synth`, RTL before V15). About
30,000 cells route in an hour on our machines and 60,000 need 18 GB, so the
block is not laid out whole. `PNR_UNITS` lists all twelve units, so a bare
`make pnr` runs the release set: nine at full size and pk_range, pk_mon and
pk_csr at the reduced sizes that `syn/config.mk` sets (below).
Each unit port becomes a pin and takes its port group's delays from the SDC
(500 ps maximum and 20 ps minimum against `clk`), measured from the clock pin
of one of the unit's own flops, so that they carry the insertion delay of the
clock tree as a neighbour's flop would.

| Unit | Cells | Macros | Cell area (um2) | Macro area (um2) | Utilization | WNS WC | WHS WC | WNS BC | WHS BC | DRC | Unrouted | Run time | RTL |
|---|---|---|---|---|---|---|---|---|---|---|---|---|---|
| pk_tbase | 1,672 | 0 | 198 | 0 | 44% | +419.7 ps | +35.4 ps | +661.3 ps | +28.4 ps | 0 | 0 | 3 min | current |
| pk_ctx | 12,912 | 18 | 1,472 | 5,056 | 31% | +444.9 ps | +11.5 ps | +720.3 ps | +8.5 ps | 0 | 0 | 127 min | before V11 |
| pk_rpt | 35,109 | 4 | 4,480 | 1,124 | 43% | +485.4 ps | +97.4 ps | +808.1 ps | +46.5 ps | 0 | 0 | 44 min | current |
| pk_notice | 12,395 | 5 | 1,288 | 1,358 | 44% | +501.3 ps | +11.6 ps | +821.6 ps | +3.8 ps | 0 | 0 | 60 min | current |
| pk_stat | 22,920 | 28 | 1,726 | 7,865 | 27% | +485.0 ps | +44.1 ps | +924.2 ps | +16.4 ps | 0 | 0 | 80 min | current |
| pk_plan | 17,777 | 10 | 2,251 | 2,094 | 37% | +239.4 ps | +29.4 ps | +898.3 ps | +10.0 ps | 0 | 0 | 20 min | current |
| pk_brx | 21,624 | 0 | 2,992 | 0 | 41% | +200.4 ps | +14.6 ps | +816.8 ps | +16.2 ps | 0 | 0 | 46 min | current |
| pk_dba | 27,968 | 8 | 4,461 | 2,247 | 42% | +259.4 ps | +8.8 ps | +858.9 ps | +12.6 ps | 0 | 0 | 92 min | current |

Each row is one `make pnr UNIT=<unit>` run with the unit port delays taken
from a unit flop's clock pin and a hold margin of 10 ps (50 ps for pk_rpt).
Cells are the flow's standard-cell count of the finished layout, without
fillers. No run time comes from a quiet machine.

- pk_rpt, pk_tbase, pk_brx and pk_plan ran on the current RTL with four cores
  each, two or three layouts at a time, beside the long list, a synthesis and a
  clean-clone CI run, at a load of 2 to 19. pk_tbase and pk_brx carry V16.
  The detailed route of pk_brx was held for about a minute while memory was
  short.
- pk_ctx ran beside an earlier pk_tbase run with four cores each, and
  simulations and synthesis, at a load of 10 to 23 on 8 cores. It has not
  changed since, except that `pk_ram_1r1w` now leaves out an unused output
  register in its REQ_REG form.
- pk_notice ran beside an earlier pk_rpt run with four cores each, then an
  earlier pk_plan run in the place of pk_rpt, and pk_stat with three cores
  beside them,
  at a load of 2 to 18. pk_stat ran with a macro halo of 4 and 25%
  utilization, after a halo of 2 at 30% left cells between two register-file
  tiles in detailed placement (DPL-0036) and a halo of 6 found no macro
  tiling (MPL-0003).
- pk_dba ran with three cores beside other layouts, the long list, synthesis
  runs, a pk_csr run and a clean-clone CI run, at a load of 8 to 20. Its
  detailed route was held for 10 minutes while memory was short. Its hold
  slack at WC (+8.8 ps) is under the 10 ps repair margin and still positive.
  V15 changes only where pk_dba's cutoff comes from, not pk_dba.

pk_rpt's clock tree step found 950 endpoints under its 50 ps margin and
inserted 2,114 hold buffers. Two earlier runs of pk_rpt differ. The RTL before
V14 (18,556 cells) passed with +0.4 ps of hold at BC. The RTL after V14 and
before V15 (32,867 cells, 104 minutes beside other runs) routed with 0 DRC
errors but -9.8 ps of hold at BC on a write data pin of its FIFO RAM fed
straight from the `tb_frame` port. The fake macros have one liberty view for
both corners, so such a pin loses about 30 ps of hold from WC to BC while the
repair works at WC, and the 50 ps margin covers that. With the minimum port
delays taken from a flop's clock pin rather than the ideal clock, the clock
tree step of pk_rpt had gone from 1,077 hold endpoints, which stopped at the
buffer limit, to 141.

pk_brx on the current RTL has +200.4 ps of setup slack at WC, against +486.0
ps for 19,262 cells on the RTL before V16. Its worst path runs from the
`tb_realign` port, with 500 ps of input delay, through the new head control of
the strobe queue (an entry that fired in a realign cycle leaves the head) into
`head_reg`.

#### Reduced unit runs

We lay out pk_range, pk_mon and pk_csr at a reduced size, because none of
them fits a unit run here at full size. The reduced pk_range passes (table
below). The runs of the reduced pk_mon and pk_csr were ended by the kernel for
lack of memory in detailed routing, and pk_csr's next run has a smaller die and
fewer threads (below).
`syn/config.mk` sets the size for that unit only, from the same sources and
SDC, so `make pnr UNIT=pk_range`, `make pnr UNIT=pk_mon` and `make pnr
UNIT=pk_csr` need no extra arguments. `make synth`, `make elab`, `make lint`
and every simulation build the full size.

- pk_range is built for 48 ONUs with `-D PK_UNIT_ONUS=48`, which sets
  `PK_NUM_ONU` in `rtl/include/pk_defs.vh` for that run. The ONU number keeps
  its 8 bits, so every port except the three per-ONU vectors keeps its width
  and the pipelines are those of the full unit. The count must be a multiple
  of 16, the group count of the window search, and 48 is the largest one
  under 35,000 cells. Below 187 ONUs the EqD value RAM is built from flops,
  and below 65 the two update queues are too, so the reduced unit keeps one
  macro of seven (the discovery log).
- pk_mon is built with `DEPTH 32` (`VERILOG_TOP_PARAMS`), an expected-burst
  list of 32 entries instead of 64. The list depth must be a power of two,
  and 64 entries give 51,944 cells. Every size keeps the five register
  files, one 64x64 for the list payload and two 32x46 for each of the op
  and suspension queues, whose depth is fixed.
- pk_csr is built with 4 pinned slots instead of 32 with `-D PK_UNIT_PINS=4`,
  which sets `PK_NUM_PINNED` for that run. Slot numbers keep their 5 bits and
  the register map keeps the words of all 32 slots, of which the missing ones
  read 0 and ignore writes. Only the four per-slot vectors (`cfg_pinned`,
  `cfg_pin_onu`, `cfg_pin_prof` and `cfg_pin_order`) narrow, with the slot
  registers and the slot state of the commit check. The count must be a power
  of two, because the slot passes of the check end on the bit above the slot
  number. Each slot costs about 840 cells. 4 is the largest count under
  40,000 cells, and no count reaches the 35,000 we aim at for a layout,
  because 2 slots still give 35,459.

The reduced pk_csr is also laid out at 55% utilization and with 2 threads
instead of 4, both set in `syn/config.mk`. Its first run (`make pnr
UNIT=pk_csr` on the RTL before V15, which has not changed pk_csr since) used
40% and 4 threads. Synthesis gave 39,683 standard cells and 18 RAM macros,
and the macros are 73% of the cell area, so the die was 227 um wide. Global
routing left no overflow and used 14.8% of the routing resources, so
congestion was not the cause. Its global route had 595,720 um of wire, more
than three times that of pk_dba, most of it in port nets, buffered long nets
and the RAM data buses that cross the die. The 4 slots are not the cause
either, because 2 slots save only about 1,700 cells.

The peak memory of detailed routing in our runs grows with the die area and
the net count. pk_stat, with half the nets of pk_dba on a die 1.5 times as
wide, needed more. A least-squares fit over the seven finished runs below
gives 0.24 GB per 1,000 um2 of die and 0.21 GB per 1,000 nets, within 0.6 GB
of each run. It predicts 22.7 GB for the first pk_csr run and 19.4 GB at 55%
with 4 threads. The rest has to come from the thread count, because detailed
routing keeps a working grid per thread. If all the growth above the 2 GB
held before the first pass scales with the threads, 2 threads give about
11 GB. That saving has not been measured here, and the run at 55% has not
been made. `scripts/pnr.sh` still prints its own core count for this unit.

| Unit | RTL | Nets | Die width | Threads | Peak memory |
|---|---|---|---|---|---|
| pk_notice | current | 14,742 | 79.8 um | 4 | 5.2 GB |
| pk_brx | current | 18,323 | 82.6 um | 4 | 6.9 GB |
| pk_rpt | before V14 | 18,366 | 94.3 um | 4 | 6.9 GB |
| pk_plan | before V15 | 16,940 | 110.7 um | 4 | 7.2 GB |
| pk_rpt | before V15 | 32,279 | 116.2 um | 4 | 10.6 GB |
| pk_dba | current | 27,332 | 128.4 um | 3 | 10.8 GB |
| pk_stat | current | 14,337 | 192.1 um | 3 | 12.8 GB |
| pk_csr, 4 slots at 40% | before V15 | 44,798 | 227.3 um | 4 | 21.3 GB, ended after 70% of the first pass |

Each row is the detailed routing step of one `make pnr UNIT=<unit>` run, with
the nets and die of that step's log and the peak memory the flow's log
reports for it.

Results of the reduced runs (`make pnr UNIT=<unit>`, RTL unchanged since V15
for all three):

| Unit | Size | Cells | WNS WC | WHS WC | WNS BC | WHS BC | DRC | Run time | Result |
|---|---|---|---|---|---|---|---|---|---|
| pk_range | 48 ONUs, hold margin 50 ps | 34,980 | +39.5 ps | +78.7 ps | +727.8 ps | +31.7 ps | 0 | 78 min | pass, second run |
| pk_range | 48 ONUs, hold margin 10 ps | 33,778 | +32.7 ps | +25.1 ps | +727.0 ps | -1.2 ps | 0 | 64 min | fail, hold at BC on a read address pin of the discovery log |
| pk_mon | DEPTH 32 | 29,852 after synthesis | +297.3 ps after global routing | | | | 815 after the first pass | 35 min | ended by the kernel for lack of memory in detailed routing |
| pk_csr | 4 slots, 40%, 4 threads | 39,683 after synthesis | | | | | 4,832 at 70% of the first pass | | ended by the kernel for lack of memory in detailed routing |

pk_range ran with three cores and pk_mon with four, beside the layouts of the
full units and a clean-clone CI run, at a load of 2 to 19. The pk_range setup
slack at WC is small: its worst path runs from the walk index to the update
queue values, which are flops at 48 ONUs. pk_mon's detailed route (10.6 GB)
was ended in its second iteration, when the CI run's builds and the pk_brx
route left too little memory. The new pk_csr setting has not run.

No reduced unit is simulated as a whole, and the three runs are for area,
timing and routability only (see the known issues). unit_range runs the
window search of pk_range alone at 48 ONUs.

Fewer ONUs shrink pk_csr little more than its two per-ONU vectors (59,148
cells at 128 ONUs), and at 64 ONUs or fewer its ONU banks fall under the
flop limit of the RAM wrappers. At full size the pinned-slot table stays in
flops for the reasons given under "Pinned-slot table" in the architecture
notes. The synthesis step with `SYNTH_HIERARCHICAL=1` on the unit alone gives
these cells per submodule on the RTL before `PK_UNIT_PINS`. A row leaves out
the instances of the other rows and counts the RAM macros it holds.

| Instance | Standard cells | Flops | Macros |
|---|---|---|---|
| pk_csr (AXI side, access, statistics window) | 1,467 | 283 | 0 |
| u_config (shadow and active registers, commit sequence) | 25,007 | 4,634 | 0 |
| u_config.u_check.u_pin | 8,640 | 808 | 0 |
| u_config.u_check.u_budget | 3,501 | 366 | 0 |
| u_config.u_check.u_profile | 3,187 | 165 | 0 |
| u_config.u_check.u_table | 2,547 | 554 | 8 |
| u_event | 7,763 | 1,093 | 0 |
| u_table (window) | 2,758 | 438 | 0 |
| u_table.u_sla_bank | 4,891 | 578 | 8 |
| u_table.u_onu_bank | 1,821 | 310 | 2 |
| total | 61,582 | 9,229 | 18 |

The synthesis keeps pk_csr_axil and pk_hs_dst inside the pk_csr row and the
sequence and verdict of pk_csr_check inside u_config.

The cells below come from the synthesis step of the layout flow alone, for
example `make -f $FLOW_HOME/Makefile DESIGN_CONFIG=syn/config.mk UNIT=pk_range
WORK_HOME=build/size/pk_range synth`. The other sizes were given on the
command line (`VERILOG_DEFINES="-D PK_UNIT_ONUS=128"`,
`VERILOG_DEFINES="-D PK_UNIT_PINS=8"` or `VERILOG_TOP_PARAMS="DEPTH 16"`),
and an empty `VERILOG_DEFINES=` or `VERILOG_TOP_PARAMS=` gives the full size.
The pk_range rows include the window search fix and the pk_csr rows the slot
option, all measured before the moved bits (V14), except the pk_csr row of
128 ONUs, which is of the RTL before V11. The pk_range and pk_mon cells are the count of the
flow's `synth_stat.txt`, which includes the macros.

| Unit | Size | Standard cells | Flops | Macros | Layout run |
|---|---|---|---|---|---|
| pk_range | 256 ONUs (full) | 49,721 | 7,603 | 7 | |
| pk_range | 128 ONUs | 45,770 | 8,476 | 3 | |
| pk_range | 64 ONUs | 37,425 | 6,968 | 1 | |
| pk_range | 48 ONUs | 32,831 | 6,118 | 1 | `make pnr UNIT=pk_range` |
| pk_mon | DEPTH 64 (full) | 51,944 | 7,493 | 5 | |
| pk_mon | DEPTH 32 | 29,852 | 4,414 | 5 | `make pnr UNIT=pk_mon` |
| pk_mon | DEPTH 16 | 18,843 | 2,871 | 5 | |
| pk_mon | DEPTH 8 | 12,854 | 2,096 | 5 | |
| pk_csr | 32 slots, 256 ONUs (full) | 60,674 | 9,225 | 18 | |
| pk_csr | 32 slots, 128 ONUs | 59,148 | 8,967 | 18 | |
| pk_csr | 8 slots | 40,503 | 6,087 | 18 | |
| pk_csr | 4 slots | 37,145 | 5,570 | 18 | `make pnr UNIT=pk_csr` (55%, 2 threads) |
| pk_csr | 2 slots | 35,459 | 5,313 | 18 | |

### Gate-level checks

`make gate` builds the netlist of `make synth` in Verilator, with functional
models of the ASAP7 cells and the macro models of `rtl/common/macros`, and
runs strobe_short on it with the reference model and scoreboard. On the
netlist of the RTL before V11 it passed in 31 min (figures above), and it has
not run on a later netlist. Yosys now writes the cell models from the flow's
liberty files, in place of the models that a script derived from the flow's
Verilog cells, and neither `make gate` nor `make xcheck-gate` has run with
them yet. Only the
invariant checker is bound, because the other checkers reach into units that
the flat netlist no longer has. `make xcheck` and `make xcheck-gate` run a
plain Verilog testbench in Icarus from X, with traffic on every port, and
check every valid, ready, strobe, irq and AXI response output in every cycle
after reset. `make xcheck` runs in CI.

### Cells per unit

From `make synth SYNTH_HIERARCHICAL=1` on the RTL before V15, which keeps the
units apart (table written by `scripts/synth_units.py`). The "before" columns
come from the same command on the RTL before V14. The run gives 300,610 cells
against 289,791 flat, because the units are not optimized across their
boundaries, and a worst `clk` slack of +271.0 ps at the slow corner (+187.5 ps
before V14). It took 14 minutes at a load of about 14.

| Unit | Cells before | Cells | Flops before | Flops | Macros | Cell area (um2) | Macro area (um2) |
|---|---|---|---|---|---|---|---|
| u_csr | 61,825 | 64,604 | 9,229 | 9,765 | 18 | 8,705 | 14,617 |
| u_map | 12,430 | 12,540 | 998 | 998 | 64 | 1,454 | 17,612 |
| u_mon | 52,718 | 53,127 | 7,498 | 7,498 | 5 | 7,310 | 559 |
| u_stat | 9,156 | 9,230 | 1,354 | 1,354 | 28 | 1,201 | 7,705 |
| u_range | 50,622 | 50,079 | 7,604 | 7,604 | 7 | 6,753 | 1,734 |
| u_dba | 25,949 | 26,126 | 6,375 | 6,375 | 8 | 4,312 | 2,202 |
| u_ctx | 8,609 | 8,609 | 1,788 | 1,788 | 18 | 1,300 | 4,953 |
| u_plan | 15,264 | 15,238 | 2,354 | 2,354 | 10 | 2,108 | 1,981 |
| u_rpt | 17,280 | 31,217 | 2,905 | 4,961 | 4 | 4,078 | 1,101 |
| u_brx | 18,915 | 18,906 | 3,554 | 3,554 | 0 | 2,688 | 0 |
| u_notice | 9,142 | 9,142 | 882 | 882 | 5 | 1,066 | 1,330 |
| u_tbase | 1,470 | 1,470 | 170 | 170 | 0 | 190 | 0 |
| top | 322 | 322 | 22 | 22 | 0 | 36 | 0 |
| total | 283,702 | 300,610 | 44,733 | 47,325 | 167 | 41,200 | 53,794 |

The moved bits cost u_rpt 13,937 cells in this table, as two banks of 1,024
bits in flops, each read through a 1,024-to-1 multiplexer for every report.
Each bank is now one fakeregfile_32x46 written one bit at a time. The
synthesis step of the layout flow on pk_rpt alone (`make -f
$FLOW_HOME/Makefile DESIGN_CONFIG=syn/config.mk UNIT=pk_rpt
WORK_HOME=build/size/pk_rpt synth`) gives 18,469 standard cells, 3,052 flops
and 6 macros, against 31,491, 5,040 and 4 with the banks in flops. u_csr
gains 536 flops for the two moved-block vectors and the compare of each
shadow write. Over the RTL before V11, u_mon went from 91,210 to 52,718 cells
with its register files (42,925 on the earlier RTL). u_csr, u_mon and u_range
are over the 40,000 cells of a unit layout.

### Worst clk paths

From `make synth` (flat) on the RTL before V15, slow corner, before placement,
as printed by the unit sections of `syn/sta.tcl`. The table gives the worst
`clk` path into each of the six units with the least slack. The per-ONU
queue flags of pk_range and the CRC of pk_map lead.

| Slack | From | To |
|---|---|---|
| +185.5 ps | `u_range.walk_idx_reg[1]` | `u_range.pqueued_reg[102]` |
| +192.3 ps | `_484274_`, a renamed flop | `u_map.crc_reg[26]` |
| +311.9 ps | `g_notice.u_notice.x_tag_reg[3]` | write data of the notice list RAM |
| +317.5 ps | `_484256_`, a renamed flop | `u_mon.u_list.open_count_reg[6]` |
| +325.3 ps | `_484252_`, a renamed flop | `u_plan.desc_last_reg[16]` |
| +346.9 ps | `u_dba.u_pass.r_weight_reg[1]` | `u_dba.u_pass.a_prev_lo_reg[36]` |

### CI time

From one `bash .ci/run` on a clean clone with an empty HOME, on a machine with
`nproc` 8 (Intel Xeon Processor @ 2.00GHz), run on the current RTL. Three
unit layouts ran beside it, at a load of 6 to 19, so every step is slower than
on a quiet machine. Later commits change only documents.

| Step | Make target | Wall time |
|---|---|---|
| Lint, both builds | `make lint BUILD=full`, `make lint BUILD=min` | 4 s and 5 s |
| Elaboration, both builds | `make elab BUILD=full`, `make elab BUILD=min` | 4 s and 4 s |
| Proofs (10), 2 jobs | `make formal FORMAL_JOBS=2` | 36 s |
| CI list of both builds, instrumented, with the coverage report (47 runs, 46 passed, unit_brx_passed a listed failure), 8 jobs | `make coverage JOBS=8` | 1,216 s |
| Start from X, RTL | `make xcheck` | 29 s |
| Mutant table (51 rows) with its eqy proofs beside the simulations | `make mutants JOBS=8` | 1,242 s (41 killed, M11, M12, M16, M21, M42, M70, M71, M73, M74 and M78 proved equivalent, none waived or open) |
| Whole run | `bash .ci/run` | 2,540 s (42 min), exit 0 |

The best whole-run figure is 36 min 38 s, from a run on an earlier
revision with little else running.

The generated C++ of the full top-level build went from 63.1 MB to 28.7 MB
when the testbench moved its register accesses into one process per direction
and ended a failing test through one process.

## Known issues

See `doc/known_issues.rst`.
