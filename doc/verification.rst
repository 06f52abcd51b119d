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

Running
-------

``make test TEST=<name> SEED=<n> BUILD=full|min`` runs one test. ``make test``
runs the CI list of ``dv/ci.list`` and ends with the tally line. A test listed
in ``dv/known_failures.list`` still runs, is reported, and does not fail the
tally. Every such test is also listed in ``doc/known_issues.rst``.

Unit tests
----------

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - unit_common
     - RAM wrappers against a behavioural array at flop and tiled sizes, the
       FIFO under random push and pop with resets, and the handshake crossing
       between 200 MHz and 533.33 MHz with resets of either side alone
   * - unit_csr
     - register reset values, W1C flags and counters meeting their clearing
       write, the table window, commit pass and swap at the superframe start,
       every refusal code, SLVERR cases and each reset alone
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
       arithmetic, and the directed cases listed below
   * - unit_plan
     - burst merging and placement against an independent placement model,
       with and without pinned bursts and quiet windows
   * - unit_map
     - CRC-32, frame order, deadline, abort at the abort point, slot states,
       slip, framer backpressure
   * - unit_tbase
     - the three frame phases, lock, missing strobe, slip and realign, cutoff
       and deadline pulses, snapshot
   * - unit_brx
     - strobes on their words and lanes, leads across a frame boundary, dead
       frames skipped, slip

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
