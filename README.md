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
changes only the commit check. Rows marked "current" were measured on the
RTL with that start map but before the swap-hold deadline rule, the swap
marks of pk_rpt and the rogue start margin (V11 to V13), the monitor's
register files and the file splits. Only the coverage row and the CI times
ran on this revision's RTL, and the other rows have not been measured again.

| Figure | Target | Measured | RTL | Make target |
|---|---|---|---|---|
| Payload with 64 saturated ONUs, 128 words overhead | at least 88% | 91.81% | current | `make test TEST=saturate_64 SEED=7` |
| Assured-rate error over 64 frames | within 1 word per frame | 0.000 words per frame short at worst | current | `make test TEST=saturate_64 SEED=7` |
| Surplus share against weight | within 2% | 0.01% at worst | current | `make test TEST=saturate_64 SEED=7` |
| Payload with 1,024 saturated allocations | | 91.80%, share error 0.01% | current | `make test TEST=share_1024 SEED=1` |
| Map for N+2 complete, 1,024 allocations, 512 grants | cycle 60,000 of frame N | frame cycle 54,660 | current | `make test TEST=map_deadline SEED=1` |
| Report at cycle 49,999 / 50,000 counts in N+2 | yes / no | 49,999 counts in N+2, 50,000 in N+3 | current | `make test TEST=map_deadline SEED=1` |
| Strobe error, leads across a frame boundary | 0 words | 0 words for every strobe (4,177 checked by the scoreboard, 92 of them in a neighbouring frame) | current | `make test TEST=strobe_cross SEED=1` |
| DBA run length, 1,024 backlogged allocations | | 3,924 to 3,970 cycles | current | `make test TEST=unit_dba SEED=1` |
| Strobe error with 32 ONUs ranged at spread delays and 8 drifting | 0 words | 0 words for every strobe (6,285 compared by the scoreboard over 175 maps), all 32 ONUs ranged by frame 112, 0 rogue words | current | `make test TEST=range_drift SEED=1` |
| Densest legal burst pattern, 64 one-word bursts per frame on the shortest profile the monitor rule admits | every delimiter matched, no rogue word | 4 frames, 256 delimiters, 0 unmatched, 0 rogue words, list peak 53 of 64 entries, 855 strobes on their words | current | `make test TEST=mon_dense SEED=1` |
| Misses of notices accepted before their cutoff and inside the horizon, notice port loaded in every cycle | 0 | 0 (other misses, all as the model predicts: late 8,007, beyond the horizon 7,888, no slot 15,879) | current | `make test TEST=notice_load SEED=1` |
| Worst setup slack of `clk` before placement, slow / fast corner | 0 ps or more | +236.7 ps / +899.1 ps | current | `make synth` |
| Worst hold slack of `clk` before placement, slow / fast corner | 0 ps or more | 0.0 ps / -1.7 ps (99 endpoints, flops to macro pins) | current | `make synth` |
| Worst setup slack of `s_axil_aclk`, slow / fast corner | 0 ps or more | +1,624.7 ps / +1,755.6 ps | current | `make synth` |
| Worst hold slack of `s_axil_aclk`, slow / fast corner | 0 ps or more | +100.2 ps / +48.9 ps | current | `make synth` |
| Standard cells and macros | | 308,372 cells, 162 macros, 95,600 um2 (42,398 um2 of cells) | current | `make synth` |
| Proofs of the common cells, queues and event rules | every proof closed | 10 of 10 unbounded proofs pass (93 s, 2 jobs) | current | `make formal` |
| Start from X, RTL in Icarus, every control output known after reset | | 20,000 clk cycles, pass | current | `make xcheck` |
| Netlist under strobe_short in Verilator, every record and strobe against the model | 0 errors | pass: 18 maps, 242 records, 194 strobes compared, 0 errors, 144 receiver strobes all on their words (build 875 s, run 976 s, 4.7 GB) | current | `make gate` |
| Start from X, netlist in Icarus | | 4,000 clk and 1,499 `s_axil_aclk` cycles, pass (build 60 s, run 857 s) | previous | `make xcheck-gate` |
| Line and branch coverage, CI list of both builds, unit and top-level tests | 90% | 99.8% of lines (3,703 of 3,709), 99.6% of branches (4,483 of 4,503), every file at 90% or more, 44 of 44 cover points | current | `make coverage` |

The saturate_64 figures come from a passing run of `make test
TEST=saturate_64 SEED=7` with every unit connected (200 frames, 35,040 strobes
all on their words, 197 maps compared record by record with the reference
model, 0 errors).

The coverage figures are the lcov counts of `verilator_coverage --write-info`
over the instrumented run of the CI list inside the CI run below (`make
coverage JOBS=8`, 42 of 42 passed). On an earlier revision the earlier report
of one run's data counted only Verilator's branch
points and gave 99.7% of lines (3,700 of 3,711) and 98.9% of branches (1,395
of 1,410). The trace counts every point of a line that holds more than one as
a branch, including a point that two builds share, so its branch count is
about three times larger. It also marks the line of an `if` as hit when only
the `else` arm runs, which adds five lines.

The long list (`make test-long-both JOBS=3`) passed 39 of 39 runs on the
RTL before the swap marks, the rogue start margin and the swap-hold deadline
rule in 4,209 s on a loaded machine, and the figures of saturate_64,
share_1024, map_deadline, notice_load, range_drift and mon_dense above come
from that run. Its longest runs were range_drift (1,187 s), report_return
(1,136 s, full build) and saturate_64 (963 s). report_return takes ONU 0 out of
service for exactly 9, 17 and 100 frames and compares all 15 estimates on its
return with the model.

The timing figures come from synthesis only, without placement or wires, from
one run of `make synth` (flat, `syn/sta.tcl` at both corners) on the current
RTL. The `s_axil_aclk` slack includes the bound of 1,875 ps on every path
between the two clocks. The block grew from 250,639 cells on the earlier RTL,
mostly in pk_mon, whose expected-burst list and event queues doubled (V1 and
V3 of the design review).

### Layout

`make pnr` runs the stock OpenROAD flow on ASAP7 once per unit, with the unit
as the top, from `syn/config.mk` and `syn/constraint.sdc` (`make pnr
UNIT=pk_rpt` runs one unit into `build/pnr/<unit>`), and
`scripts/pnr_report.py` prints the table. The block has 308,372 cells. About
30,000 cells route in an hour on our machines and 60,000 need 18 GB, so the
block is not laid out whole. `PNR_UNITS` lists the nine units under 40,000
cells (pk_tbase, pk_rpt, pk_ctx, pk_stat, pk_notice, pk_map, pk_plan, pk_brx
and pk_dba). pk_range, pk_mon and pk_csr are set up for layout at a reduced
size (below).
Each unit port becomes a pin and takes its port group's delays from the SDC
(500 ps maximum and 20 ps minimum against `clk`), measured from the clock pin
of one of the unit's own flops, so that they carry the insertion delay of the
clock tree as a neighbour's flop would.

| Unit | Cells | Macros | Cell area (um2) | Macro area (um2) | Utilization | WNS WC | WHS WC | WNS BC | WHS BC | DRC | Unrouted | Run time | RTL |
|---|---|---|---|---|---|---|---|---|---|---|---|---|---|
| pk_tbase | 1,691 | 0 | 203 | 0 | 44% | +522.1 ps | +35.7 ps | +711.6 ps | +32.3 ps | 0 | 0 | 11 min | current |
| pk_ctx | 12,912 | 18 | 1,472 | 5,056 | 31% | +444.9 ps | +11.5 ps | +720.3 ps | +8.5 ps | 0 | 0 | 127 min | current |
| pk_rpt | 18,548 | 4 | 2,425 | 1,124 | 42% | +560.2 ps | +37.1 ps | +806.4 ps | +7.8 ps | 0 | 0 | 118 min | before the swap marks |
Each row is one `make pnr UNIT=<unit>` run with the unit port delays taken
from a unit flop's clock pin and a hold margin of 10 ps. Cells are the
flow's standard-cell count of the finished layout, without fillers. The runs
were made two at a time with four cores each, beside simulations and
synthesis at a load of 10 to 23 on 8 cores, so the run times are those of a
loaded machine. The pk_rpt row is of the RTL before a swap marked the runs
old (22 flops more). pk_tbase and pk_ctx have not changed since, except that
`pk_ram_1r1w` now leaves out an unused output register in its REQ_REG form.

#### Reduced unit runs

We lay out pk_range, pk_mon and pk_csr at a reduced size, because none of
them fits a unit run here at full size. None has been laid out yet.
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
- pk_mon is built with `DEPTH 8` (`VERILOG_TOP_PARAMS`), an expected-burst
  list of 8 entries instead of 64. The list depth must be a power of two, and
  16 entries still give 38,928 cells. These pk_mon figures were measured before the list
  payload and the op and suspension queues moved into register files. The
  same synthesis step now gives 51,944 cells and 7,493 flops at DEPTH 64, and
  the reduced sizes have not been measured again.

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

No reduced build is simulated, and the three runs are for area, timing and
routability only (see the known issues).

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
WORK_HOME=build/size/pk_range synth`, on the current RTL. The intermediate
sizes were given on the command line (`VERILOG_DEFINES="-D PK_UNIT_ONUS=128"`,
`VERILOG_DEFINES="-D PK_UNIT_PINS=8"` or `VERILOG_TOP_PARAMS="DEPTH 16"`), and
an empty `VERILOG_DEFINES=` or `VERILOG_TOP_PARAMS=` gives the full size.

| Unit | Size | Standard cells | Flops | Macros | Layout run |
|---|---|---|---|---|---|
| pk_range | 256 ONUs (full) | 50,084 | 7,603 | 7 | |
| pk_range | 128 ONUs | 47,500 | 8,476 | 3 | |
| pk_range | 64 ONUs | 37,283 | 6,968 | 1 | |
| pk_range | 48 ONUs | 32,900 | 6,118 | 1 | `make pnr UNIT=pk_range` |
| pk_mon | DEPTH 64 (full) | 88,117 | 13,574 | 0 | |
| pk_mon | DEPTH 32 | 55,907 | 8,735 | 0 | |
| pk_mon | DEPTH 16 | 38,928 | 6,312 | 0 | |
| pk_mon | DEPTH 8 | 29,843 | 5,097 | 0 | `make pnr UNIT=pk_mon` |
| pk_csr | 32 slots, 256 ONUs (full) | 60,674 | 9,225 | 18 | |
| pk_csr | 32 slots, 128 ONUs | 59,148 | 8,967 | 18 | |
| pk_csr | 8 slots | 40,503 | 6,087 | 18 | |
| pk_csr | 4 slots | 37,145 | 5,570 | 18 | `make pnr UNIT=pk_csr` |
| pk_csr | 2 slots | 35,459 | 5,313 | 18 | |

### Gate-level checks

`make gate` builds the netlist of `make synth` in Verilator, with functional
models of the ASAP7 cells that `scripts/gate_models.py` derives from the
flow's cell models and checks against their truth tables, and the macro
models of `rtl/common/macros`, and runs strobe_short on it with the reference
model and scoreboard. On the netlist of the current RTL it passed in 31 min
(figures above). Only the
invariant checker is bound, because the other checkers reach into units that
the flat netlist no longer has. `make xcheck` and `make xcheck-gate` run a
plain Verilog testbench in Icarus from X, with traffic on every port, and
check every valid, ready, strobe, irq and AXI response output in every cycle
after reset. `make xcheck` runs in CI.

### Cells per unit

From `make synth SYNTH_HIERARCHICAL=1` on the current RTL, which keeps the
units apart (table written by `scripts/synth_units.py`). It gives 320,775
cells against 308,372 flat, because the units are not optimized across their
boundaries, and a worst `clk` slack of +279.8 ps at the slow corner.

| Unit | Standard cells | Flops | Cell area (um2) | Macros | Macro area (um2) |
|---|---|---|---|---|---|
| u_csr | 60,079 | 9,229 | 8,177 | 18 | 14,617 |
| u_map | 12,480 | 998 | 1,446 | 64 | 17,612 |
| u_mon | 91,210 | 13,899 | 12,603 | 0 | 0 |
| u_stat | 9,112 | 1,354 | 1,201 | 28 | 7,705 |
| u_range | 50,716 | 7,603 | 6,816 | 7 | 1,734 |
| u_dba | 25,930 | 6,375 | 4,297 | 8 | 2,202 |
| u_ctx | 8,609 | 1,788 | 1,300 | 18 | 4,953 |
| u_plan | 14,955 | 2,354 | 2,082 | 10 | 1,981 |
| u_rpt | 17,018 | 2,883 | 2,282 | 4 | 1,101 |
| u_brx | 19,782 | 3,554 | 2,771 | 0 | 0 |
| u_notice | 9,092 | 882 | 1,058 | 5 | 1,330 |
| u_tbase | 1,470 | 170 | 190 | 0 | 0 |
| top | 322 | 22 | 36 | 0 | 0 |
| total | 320,775 | 51,111 | 44,258 | 162 | 53,235 |

Against the same command on the earlier RTL, u_mon went from 42,925 to
91,210 cells (64-entry list and larger queues) and u_rpt from 6,368 to
17,018 (the record of six runs and the history marks). The area was not
reduced.

### Worst clk paths

From `make synth` (flat) on the current RTL, slow corner, before placement.
The table gives the worst path into each of the six units with the least
slack. The read address of the map record RAM and `s_ntc_tready`, the two
worst paths of the earlier RTL, are no longer among them.

| Slack | Cells | From | To |
|---|---|---|---|
| +236.7 ps | 31 | `_514997_`, a renamed flop | `u_map.crc_reg[23]` |
| +239.4 ps | 35 | `u_range.walk_idx_reg[1]` | `u_range.queued_reg[240]` |
| +258.0 ps | 31 | `_514973_`, a renamed flop | `u_plan.grp_len_reg[16]` |
| +348.8 ps | 31 | `u_csr.u_check.state_reg[1]` | `u_csr.u_check.p1_len_reg[16]` |
| +369.0 ps | 29 | `_514979_`, a renamed flop | `u_mon.u_list.open_count_reg[6]` |
| +401.7 ps | 29 | `g_stat.u_stat.u_rmw.s3_late_reg` | `g_stat.u_stat.u_rmw.res_data[12]` |

These paths were measured before pk_csr was split into modules. The commit
check is now instantiated as `u_csr.u_config.u_check`.

### CI time

From one `bash .ci/run` on a clean clone with an empty HOME, on a machine with
`nproc` 8 (Intel Xeon Processor @ 2.00GHz), run on the revision that added the
model's history marks. Two unit layouts, a `make synth` and two single tests
ran beside it, so every step is slower than on a quiet machine. Later commits
change only documents and the layout settings.

| Step | Make target | Wall time |
|---|---|---|
| Lint, both builds | `make lint BUILD=full`, `make lint BUILD=min` | 7 s and 6 s |
| Elaboration, both builds | `make elab BUILD=full`, `make elab BUILD=min` | 8 s and 7 s |
| Proofs (10), 2 jobs | `make formal FORMAL_JOBS=2` | 63 s |
| CI list of both builds, instrumented, with the coverage report (42 runs, 42 passed), 8 jobs | `make coverage JOBS=8` | 1,696 s |
| Start from X, RTL | `make xcheck` | 105 s |
| Mutant table (42 rows) with its eqy proofs beside the simulations | `make mutants JOBS=8` | 1,780 s (34 killed, M11, M12, M16, M21, M42, M71 and M73 proved equivalent, M70 waived) |
| Whole run | `bash .ci/run` | 61 min 12 s, exit 0 |

The best whole-run figure is still 36 min 38 s, from a run on an earlier
revision with little else running.

The generated C++ of the full top-level build went from 63.1 MB to 28.7 MB
when the testbench moved its register accesses into one process per direction
and ended a failing test through one process.

## Known issues

See `doc/known_issues.rst`.
