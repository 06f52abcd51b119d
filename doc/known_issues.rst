Known issues
============

Each line is a feature not built yet, a target not met, a test that fails or a
weakness found by reasoning or by a probe, with its reason. Failing tests in
this list also stand in ``dv/known_failures.list``, so they run in CI and are
reported without failing it.

Targets and checks not yet run
------------------------------

- ``make pnr`` is not set up. The synthesized design has 250,639 cells and
  162 macros (``make synth``), well over the 40,000 cells that route in
  reasonable time, so the layout will have to run at reduced size or unit by
  unit.
- Coverage and formal targets are not in CI yet.
- The timing figures (``make synth``, +106.9 ps for ``clk`` at the slow
  corner) come from synthesis without placement or wires. The worst path
  drives the read address of all 32 tiles of the map record RAM, and its
  buffer tree will only be known after placement.
- The CI list takes well over the ten minutes aimed at, because the top-level
  tests simulate millions of cycles each. The longest tests (saturate_64,
  map_deadline, share_1024, rotation_512, commit_flag_clear) are in the long
  list (``make test-long``) and are not run by CI.
- A top-level simulator build took 538 s with 4 jobs on the shared 8-core
  machine (load average about 25), and 1,288 s under heavier load. Both builds
  are compiled before their first top-level test can start, so the build sets
  the shortest possible CI time.

Verification gaps
-----------------

- The exact meeting of a commit's swap and a clearing write of SWAPPED cannot
  be aimed from the ports, because an AXI write takes 5 to 6 cycles to cross.
  commit_flag_clear sweeps the clearing write around the swap from the ports,
  and unit_csr lines the two up in the same cycle.
- M70 survives and is believed equivalent (``dv/mutants_open.list``), but eqy
  cannot prove it. It sits on the line and makes the change that M08 made
  before the line moved. The EqD bits it changes sit in the storage of the pk_range
  op FIFO, which eqy either matches, and then its partitions differ, or leaves
  unmatched, and then the two copies start from different contents and
  ctx_op_arg differs while the FIFO is empty. M11, M12 and M16 are proved
  equivalent by eqy from the state after reset. One mutant (M15) is waived
  because its loop never ends.
- The eqy proofs of M11, M12 and M16 took 11, 12 and 5 minutes on the shared
  machine and run again in every mutant run.

- Energy of an honest ONU that arrives a few bits late spills into the guard
  after its burst, which lies outside every extent, so range_drift counts 546
  rogue words with no rogue transmitter. The block and the model agree, and
  the rule may need a margin of DRIFT_WINDOW.
- The population applies a change of drift only to maps delivered after it,
  so drift_window moves an ONU out of its window from the next delivered map
  on, not inside a map already sent.

Weaknesses
----------

- History entries carry a 3-bit frame tag. An ONU that returns to service after
  more than 8 frames out can see its estimate reduced by old grants until its
  allocations have been planned three times.
- The last grant frame is kept in 16 bits, so an allocation that gets no grant
  for 65,536 frames can wait up to POLL_PERIOD frames longer for its poll.
- The unit test of pk_range never exercises the forwarding of an EqD value
  into its two fetch stages, which matters only when a second swap of a queued
  ONU lands within two cycles of that ONU's fetch.
- When a commit raises CUTOFF from 0, the swap frame takes its cutoff in frame
  cycle 0, but the open frame of pk_notice and the report hold of the
  reference model still compare the frame cycle with the new CUTOFF. Up to
  that value both treat the frame as before its cutoff. No test raises CUTOFF
  from 0.
- ``s_ntc_tready`` follows ``tb_cutoff`` of the same cycle, so the port sees
  the 17-bit magnitude compare of pk_tbase ahead of its 600 ps output delay.
  ``make synth`` gives that path +202.7 ps before placement, the second worst
  of the block.
- A request of the AXI crossing can be taken a second time after a reset of
  the ``clk`` side alone. The second take is answered SLVERR while the sweep
  runs and is not applied.
- Mutant M71 (the reset value of the read-out mark in the merge stage of
  pk_notice) survives unit_notice for the same reason as M42 below: the mark
  only feeds the update stage's mark, which is read together with a valid that
  the same reset clears. No eqy proof was tried.
- Mutant M42 (the reset value of the read-out mark in the update stage of
  pk_notice) survives unit_notice and is listed in ``dv/mutants_open.list``.
  The mark is read only together with the stage's valid, which the same reset
  clears, so it is believed equivalent. An eqy proof with the update stage left
  unmatched did not close, because the partitions that hold the RAM write port
  see the sweep's done flag as a free input.
- pk_mon tracks 32 expected bursts. A descriptor reaches it when the lock-open
  reader of pk_brx takes it, up to 16 bursts ahead, and it stays until the
  later of its lock close plus 384 words and its last word. More than about 16
  bursts within 640 words overflow the list (a checker assertion fires). A
  burst whose reset word lies before the lock open of the burst 16 places
  earlier is not yet known when its first words arrive, so energy in those
  words counts as rogue. Neither case is covered by a test.
- No test drives a statistics counter to its 48-bit saturation, which would
  take 2^31 updates.
- pk_mon holds a window of two parts as two list entries, the first closed at
  the frame end and the second opened at word 0. When the part in the next
  frame is shorter than DELIM(0) + 8 - CLOSE_LAG(0) words, the lock close
  falls before the frame end, and the first entry still takes delimiters up to
  the frame end that should count as unmatched, and the checker assertion
  ``a_load_lock_window`` fires on the second entry. The reset profile values
  (CLOSE_LAG 40, DELIM 32) never give such a window, and no test sets them so.
- With CUTOFF 0 or 1 in the frame of a commit swap, pk_notice reads the slot
  number of rank 0 from the old order in the cutoff cycle while the slot
  fields already come from the new table. No test covers it.
- For ALLOC_RANGE and PIN_OVERLAP the specification gives REFUSE.INDEX as the
  first failing entry, which is not exact when several entries overlap. The
  commit check reports the lowest ONU of any overlapping pair (the later burst
  in OFFSET order for slots), the reference model the lowest entry that
  overlaps a lower-numbered one. unit_csr checks the former, and no top-level
  test reaches such a table.
- With QW_ALLOW at its reset value 0 no ranging window fits, so an ONU in
  MODE 1 waits for ever and no flag or counter shows it.
- The notice miss cause "expired" needs a slip that skips a cutoff. The
  testbench models do not follow such a slip, so no top-level test produces
  it. unit_notice does.
- The FIFO proof of ``unit_common`` (``fifo_bmc``) proves count, ready and
  valid of the RAM form for every cycle, but word order and data only to a
  depth of 15 cycles. An unbounded run did not finish in 10 minutes.
- Mutant M23's text occurs twice in ``pk_csr_bank.v``, so the mutant runner
  finds it by its line number alone, and a moved line will need a new draw.
- pk_plan now lets a cutoff in the realign cycle start a clean run after the
  slip has closed the run in progress. strobe_realign covers it at the top
  level, but unit_plan has no case with a slip and a cutoff in one cycle, nor
  one where a realign lands before a run reaches its observation step.
