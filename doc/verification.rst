Verification
============

The block is verified at two levels. The hardest units (pk_dba, pk_ctx and
pk_plan) and every other unit have a testbench of their own in ``dv/unit``. The
top-level testbench in ``dv/tb`` drives ``pk_top`` through its ports only and
compares every map record and every strobe with the transaction-level reference
model in ``dv/model/pk_ref_pkg.sv``. The model and the top-level tests were
written from the specification by engineers who did not read the RTL. Expected
values come from the model, from the specification or from an independent model
inside a unit testbench, never from the design.

Every test runs with assertions on, a cycle watchdog, a fixed seed and random
initial state of the RAM models (``+verilator+rand+reset+2``). The bound
checkers in ``dv/checkers`` hold the protocol rules of the common cells and of
each unit, and ``pk_inv_chk`` holds the invariants of the whole block.

The scoreboard keeps its own copy of the time base and, like the block, acts on
a frame strobe in the cycle after it. A report, notice, map beat or receiver
strobe in the strobe cycle is therefore judged against the flywheel time, and a
slip discards the planned maps and the expected strobes from the next cycle on.

Running
-------

``make test TEST=<name> SEED=<n> BUILD=full|min`` runs one test. ``make test``
runs the CI list of ``dv/ci.list`` and ends with the tally line. A test listed
in ``dv/known_failures.list`` still runs, is reported, and does not fail the
tally. Every such test is also listed in ``doc/known_issues.rst``.

``make test-both`` runs the CI list of both builds in one run, as ``.ci/run``
does. The list runs ``JOBS`` tests at a time, by default one per core
(``nproc``). The simulator of each build is compiled once, with all jobs,
while the unit tests start beside it on one core each, and the top-level
tests of that build share the binary. A binary is compiled again only when a
source or a build option has changed. Compiled objects are cached by ccache
when it is installed.

Every unit test, and the self-test of the reference model (``model``), is
described by lines of ``dv/unit/units.list`` and built and run by
``scripts/unit.sh``. A line names the test, its kind, the testbench top, the
results the testbench prints, and the files it needs:

.. code-block:: text

   unit_ctx     sim     tb_ctx     ctx      dv/checkers/pk_ctx_chk.sv dv/unit/ctx/tb_ctx.sv

RTL modules are found in ``rtl/units`` and ``rtl/common`` by their file names,
so a line names only the testbench, its packages and the checkers to bind. The
testbench is run once for each result, with ``+TEST=<result>``, ``+seed=<n>``
and ``+SEED=<n>``, Verilator's random initial state and the same seed. A
result passes when the simulator exits with status 0, the log holds
``PASS <result>``, and it holds no ``FAIL`` line, no ``%Error`` and no failed
assertion. The test passes when every result of every line passes. Lines with
the same top, files and options share one build.

To add a unit test, we add its line to ``dv/unit/units.list`` and a row with
its seed to ``dv/ci.list``. Nothing else is needed. Options starting with
``-`` go to Verilator, options starting with ``+`` go to the simulation, and a
``-W`` option replaces the default warning options (``-Wno-fatal -Wno-lint
-Wno-style``), so ``-Wwarn-WIDTH``, which Verilator enables anyway, builds with
Verilator's own warnings, all fatal. A ``lint`` line runs ``verilator -Wall`` on one module, and a
``script`` line runs a script of its own that prints a ``PASS`` line for each
result (``dv/unit/common/cells.sh``, the lint and macro mapping checks of the
common cells).

Unit tests
----------

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - unit_common
     - RAM wrappers against a behavioural array at flop and tiled sizes, the
       FIFO in both forms under random push and pop with resets, and the
       handshake crossing between 200 MHz and 533.33 MHz with resets of either
       side alone. sby proves that the RAM form of the FIFO (32 x 17) gives the
       count, ``in_ready`` and ``out_valid`` of a plain FIFO in every cycle
       (abc pdr), and word order and data for 15 cycles after reset
   * - unit_csr
     - register reset values, W1C flags and counters meeting their clearing
       write, the table window, commit pass and swap at the superframe start,
       every refusal code, SLVERR cases and each reset alone, blocks sharing a
       FIRST in consecutive ONUs, a reset in the SLA pass of a check, and the
       order and overlap of 32 pinned slots
   * - unit_ctx
     - random report, ONU and debug ops against a reference array, forwarding
       of back-to-back ops, DBA passes with debug reads in the gaps
   * - unit_rpt
     - every drop cause and its order, reports at the cutoff cycle, the drain
       before the run, the hold until the run ends, a full FIFO with nothing lost
   * - unit_range
     - preset-mode entry, delivery and abort of the EqD map, an unchanged
       preset ONU across a later swap, grant enables sampled at the cutoff
   * - unit_dba
     - many consecutive runs against an independent model of the DBA
       arithmetic, several pinned grants to one allocation (back to back and
       apart), and the directed cases listed below
   * - unit_plan
     - burst merging and placement against an independent placement model,
       with and without pinned bursts and quiet windows
   * - unit_map
     - CRC-32, frame order, deadline, abort at the abort point, slot states,
       slip, framer backpressure, descriptor and record reads of the ring
   * - unit_tbase
     - the three frame phases, lock, missing strobe, slip and realign in the
       cycle after the strobe, strobes in consecutive cycles and one cycle ahead
       of word 0, cutoff and deadline pulses (also at 0), snapshots around strobes
   * - unit_brx
     - strobes on their words and lanes, leads across a frame boundary, dead
       frames skipped, slip
   * - unit_notice
     - notices at nine in ten cycles against a model of the store and the
       read-out: every miss cause, back-to-back notices to one cell, demand
       saturation, the horizon edges, a notice in the cycle before the cutoff,
       slots reassigned by table changes, skipped cutoffs, ``rst`` in the
       read-out and in mid-traffic, the ready rule and the pinned grant list
   * - unit_mon
     - pk_mon and pk_ctx_arb against a transaction model of the monitor over
       eight frames of random bursts and windows: matching with overlapping
       and frame-crossing lock windows, windows of two parts answered on both
       sides of the frame end, second and stray delimiters, drift
       blocks, corrections and their release, window and missing-run
       suspensions, received-burst events, rogue words in total and per frame,
       a slip that drops bursts already fed, ranging ops sharing the context
       port, and the same run with ``ROGUE_EN = 0``
   * - unit_stat
     - granted and received words against a model of the map stream and the
       frame ring, aborted maps, reads bounded during traffic and exact after
       it, an update meeting a read and a clear, clear-all under traffic, two
       maps of 512 grants, reset in traffic
   * - unit_plan (windows)
     - ranging and discovery records and window descriptors of either part,
       descriptor record index and count of every burst
   * - unit_range (window phase)
     - ranging and discovery windows against an independent model of the
       window rules, with a fast time base: the list per cutoff, placement in
       one or two parts, EqD at random, at exactly EQD_MAX and one bit beyond,
       silent and double answers with retries and the failure, a discovery log
       overflow, a window cancelled by an aborted map, a suspended ONU ranged
       again to the same EqD, a drift correction and its done notice

Top-level tests of ranging and the arrival monitor
--------------------------------------------------

The ONU population answers every window grant with EqD 0, from its own required
EqD, and the burst-receiver model drives the PHY measurement and energy inputs
from the arrivals it computes. The reference model takes the measurements from
the port, so window records, EqD updates and the monitor counters are predicted
from what the block saw.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - range_drift
     - discovery of 32 ONUs and the discovery log, ranging of all 32 at delays
       spread from 0 to EQD_MAX, then 64 frames of slow drift of eight ONUs in
       both directions with their corrections; prints every strobe error and
       the worst arrival error of each drifting ONU (long list)
   * - range_max
     - two-part windows at EQD_MAX = 1,600,000 bits: EqD exactly EQD_MAX is
       ranged, one bit more fails on both attempts with RANGE_FAIL and
       RANGE_ONU, EqD 0 is ranged
   * - range_again
     - an ONU suspended for missing bursts and then an ONU after a reset of the
       ``clk`` domain alone are ranged again while holding their old EqD, and
       get the same EqD
   * - drift_window
     - an arrival 600 bits late while bursts are planned (suspension, strobes
       of the planned bursts, no overlap), three missing bursts, an unmatched
       delimiter, rogue energy, and a new preset that brings the ONU back
   * - range_log
     - a discovery window answered by 40 ONUs fills the log of 32 entries,
       and the 8 answers beyond it count in DISC_OVF and set the DISC_OVF flag
       and ``irq``. Firmware reads all 32 entries (word and bit against the
       model) and the level falls to 0. The flag and the counter stay until
       cleared, and a second window of 12 answers fits in the log
   * - range_rst
     - ``rst`` alone in a ranging window at three points: after the cutoff
       that decided it but before its grant was delivered, after the ONU's
       delimiter was measured but before the lock close, and after the lock
       close but before the result. After each reset the registers, tables
       and flags read their reset values, ``irq`` is low, no strobe, window
       record or EqD update follows before the next commit, and the
       interrupted ONU is then ranged to the same EqD as a first ranging

Directed cases of the second review
-----------------------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Test
   * - S1, overhead of the waiting ONUs above the capacity left
     - unit_dba (overhead case: 100 assured ONUs and 156 surplus-only ONUs)
   * - S2, zero open weight
     - unit_dba (all-limited case)
   * - S3, ranging an ONU that holds an old EqD
     - range_again
   * - S4, a later commit must not restore a preset EqD
     - unit_range (unchanged preset ONU across a second swap)
   * - S3 at unit level
     - unit_range (window phase: ONU 5 suspended, ranged again, same EqD)
   * - S5, maps too late for the ONUs
     - unit_map (abort at T_EQ + TX_LATENCY before the frame) and unit_csr
       (TIMELINE refusal of an abort lead before the deadline)

Mutants
-------

``dv/mutants.tsv`` lists deliberate test bugs: one-line faults drawn with
``scripts/mutant_draw.sh`` (lines drawn with ``shuf`` from each unit, the fault
taken from a fixed operator list, half of them in control logic). Each is
applied to a copy of the tree by ``scripts/mutant_run.sh`` and run against the
unit test named in its row. A unit's rows are drawn once its own test passes,
and the table is committed before any run. A fault that does not build, or
whose line is gone, leaves the table; a survivor gets a new test or a written
waiver in ``dv/mutants_waived.list``.

A mutant is killed when its unit test fails in simulation, by a check, an
assertion or the cycle watchdog. A build error or a wall-clock time-out is no
kill. Each mutant builds only the sources its unit test names in
``dv/unit/units.list``, on one core, and the objects that the fault leaves
unchanged come from ccache when it is installed (``.ci/run`` installs it).

A survivor that is equivalent to the design is proved so with eqy, and the
proof in ``dv/mutants_equivalent.list`` runs again in every mutant run. A proof
counts only when eqy ends with PASS. Mutants that change the reset value of a
register (M11, M12, M16) are proved by ``dv/formal/eqy/reset_value.sh``. Both
copies start in the state that one reset cycle leaves, the register and the
state machine that decides when it is read are left unmatched, and the abc pdr
engine finds the invariant that the copies agree wherever the register is
read. Submodules are black boxes, so their inputs are compared and their
outputs are taken as equal. A survivor without a finished proof stays in
``dv/mutants_open.list`` with its reason and in ``doc/known_issues.rst``.

Register and statistics tests
-----------------------------

These tests read the register map as the specification lists it, so a register
added to the design but not to the specification shows up as a mismatch. They
drive the PHY measurement, energy and notice inputs themselves by forcing the
ports, so they do not depend on the burst-receiver and notice models. The
register header ``sw/pk_regs.h`` is read by ``regs_reset`` at run time and its
offsets, counter offsets, flag bits and refusal codes are compared with the
tables of the specification.

Notice tests
------------

The notice tests drive ``s_ntc`` through ``pk_ntc_src``, which can hold a beat
at a given cycle until it is accepted or offer a new beat in every cycle. The
scoreboard passes every accepted beat to the reference model, which keeps the
notice store, reads it out at each cutoff and compares the pinned bursts and
pinned grants of every map field for field. It also checks that
``s_ntc_tready`` is low exactly in the 32 read-out cycles after each cutoff,
and it allows READY low in the strobe cycle and the next cycle of a realign.
Every test ends by reading NTC_ACCEPTED to NTC_QW_DROP and NOTICE_MISS over
AXI and comparing them with the model's counts. The directed tests also check
their counts and grants against values worked out from the specification.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - regs_reset
     - every offset of the register map after reset, every unmapped offset
       reading 0 and a sample ignoring writes, the writable bits of every
       register, the register header, and the clearing write of every flag
       and counter that the testbench can provoke (LOCK, RPT_DROP, UNMATCHED,
       ROGUE, REFUSED, SHADOW_WR, SWAPPED, DEADLINE, ABORT, MISSING)
   * - stat_counts
     - granted words against the grant records of delivered maps and received
       words against the measured bursts, with one ONU silent, a clear of one
       allocation in mid-traffic, and a clear-all sweep during which a map is
       delivered, an allocation is cleared and a counter is read
   * - min_options
     - in the min build, notices taken and dropped, a statistics window of
       zeros, no rogue count and CAPABILITY bits 2:0 at 0; in the full build
       the same stimulus expects each unit present
   * - commit_records
     - a table with a record count of 513 refused with reason 9, the active
       bank and the maps unchanged, then the table at 512 swapped in
   * - commit_range_fit
     - ONUs in MODE 1 with QW_ALLOW 0, with a two-part window whose grant
       would cross the frame end, and with a window over twice QW_ALLOW, each
       refused with reason 11 and the index the model gives, then a window of
       one part swapped in with the ranging windows in the maps
   * - commit_index
     - REFUSE.INDEX against the model for ALLOC_RANGE with two overlapping
       pairs, with nested blocks at one FIRST and with a block past the end,
       and for PIN_OVERLAP with two bursts inside a long one and two at one
       OFFSET
   * - commit_cutoff
     - commits of CUTOFF from 50,000 to 0, from 0 to 1 and from 1 to 50,000,
       each with a new slot at the head of the pinned order, while notices
       come at full load and reports flow; every record of every map against
       the model, the notice counters, no abort and no deadline miss. It also
       fails if a cutoff of any test comes while pk_range still scans the ONUs
       of a swap
   * - notice_load
     - a beat offered in every cycle for 12 frames, to all 32 pinned slots on
       two profiles, among 32 saturated allocations whose bursts split around
       the pinned ones; every notice accepted in time becomes a grant of
       exactly its demand (checked by a separate tally in the testbench), and
       the misses by cause are printed. In the min build the same stimulus
       checks that every beat is accepted, nothing is pinned, CAPABILITY bit 0
       is 0 and every counter stays 0
   * - notice_late
     - notices in cycle CUTOFF - 1 (granted) and in the cutoff cycle (held
       through the read-out, then late), for a frame already cut, for the
       horizon's last frame and the one past it, without a slot, with a
       reserved bit, and above SIZE
   * - notice_corner
     - three notices to one cell in consecutive cycles, saturated demand, and
       a commit between notices and their cutoff that reassigns one slot,
       disables another and takes an ONU out of service, with notices for the
       old and the new owner of one cell
   * - notice_reset
     - ``rst`` alone with demand stored for 16 frames and a beat on the port,
       a beat offered from the first cycle after ``rst`` falls, and no pinned
       grant from before the reset once the slots are committed again
   * - notice_qw
     - a discovery window over a pinned slot: the pinned burst is dropped and
       counted in NTC_QW_DROP, the other pinned grant of the frame stays, and
       no burst overlaps the window
