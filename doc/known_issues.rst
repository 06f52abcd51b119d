Known issues
============

Each line is a feature not built yet, a target not met, a test that fails or a
weakness found by reasoning or by a probe, with its reason. Failing tests in
this list also stand in ``dv/known_failures.list``, so they run in CI and are
reported without failing it.

Features not built
------------------

- The notice queue (pk_notice) is not built. The notice port accepts and
  discards every beat in both builds, and CAPABILITY bit 0 reads 0.
- The arrival monitor (pk_mon) is not built: no drift tracking, no suspension,
  no missing-burst count and no rogue-energy count. The PHY measurement and
  energy inputs have no load.
- The statistics (pk_stat) are not built, and CAPABILITY bit 1 reads 0.
- Discovery and ranging windows of pk_range are not built. An ONU in MODE 1
  (enabled for ranging) therefore never enters service. The rule that a ranging
  grant is answered with EqD 0 is in the specification only.
- Because the three optional parts are absent, the min build differs from the
  full build only in the build parameters.

Targets and checks not yet run
------------------------------

- ``make pnr`` is not set up. The synthesized design has about 170,000 cells
  (``make synth``), well over the 40,000 cells that route in reasonable time,
  so the layout will have to run at reduced size or unit by unit.
- Coverage and formal targets are not in CI yet.
- The worst setup path of ``clk`` before placement runs from the
  ``frame_strobe_lane`` input through the realign mux of pk_tbase into the
  strobe queues of pk_brx, with only +34.8 ps of slack (``make synth``). It is
  likely to fail once wires are added, and the time base should register the
  strobe before it steers the word counters.
- The CI list takes well over the ten minutes aimed at, because the top-level
  tests simulate millions of cycles each. The longest tests (saturate_64,
  map_deadline, share_1024, rotation_512, commit_flag_clear) are in the long
  list (``make test-long``) and are not run by CI.
- About two thirds of the CPU time of a top-level test goes into committing
  the non-blocking assignments of the AXI BFM. Verilator inlines its write and
  read tasks at every call site in the tests, which gives about 3,700
  assignment sites on the AXI pins, and each is checked on every evaluation.
  Driving the pins from one process per direction, with the tasks handing
  their access to it, cut the CPU time of smoke from 19.6 s to 7.6 s and of
  report_drop from 67.4 s to 21.4 s in a trial build, with both tests passing.
  The testbench has not been changed yet.
- A top-level simulator build took 538 s with 4 jobs on the shared 8-core
  machine (load average about 25), and 1,288 s under heavier load. Both builds
  are compiled before their first top-level test can start, so the build sets
  the shortest possible CI time.

Verification gaps
-----------------

- The 512-record refusal of the commit check is tested in unit_csr and the
  model self-test but not at the top level.
- The exact meeting of a commit's swap and a clearing write of SWAPPED cannot
  be aimed from the ports, because an AXI write takes 5 to 6 cycles to cross.
  commit_flag_clear sweeps the clearing write around the swap from the ports,
  and unit_csr lines the two up in the same cycle.
- M08 survives and is believed equivalent (``dv/mutants_open.list``), but eqy
  cannot prove it. The EqD bits it changes sit in the storage of the pk_range
  op FIFO, which eqy either matches, and then its partitions differ, or leaves
  unmatched, and then the two copies start from different contents and
  ctx_op_arg differs while the FIFO is empty. M11, M12 and M16 are proved
  equivalent by eqy from the state after reset. One mutant (M15) is waived
  because its loop never ends.
- The eqy proofs of M11, M12 and M16 took 11, 12 and 5 minutes on the shared
  machine and run again in every mutant run.

- range_max fails on the full tree: the in-flight bound of the lock-close
  strobe queue in pk_brx (``a_inflight_bound`` of ``pk_brx_queue_chk``) fires
  near cycle 1,185,000, with ranging windows of two parts at EQD_MAX =
  1,600,000 bits. The records and EqD values matched the model up to then.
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
- A request of the AXI crossing can be taken a second time after a reset of
  the ``clk`` side alone. The second take is answered SLVERR while the sweep
  runs and is not applied.
- Pinned grants carry ONU 0 and profile 0, and the read-out checks the
  grant-enable bit of ONU 0, until pk_csr provides the ONU and profile of each
  pinned slot (``cfg_pin_onu`` and ``cfg_pin_prof``). Until then the notice
  counters are not readable, because the events of pk_notice are not yet
  connected to pk_csr.
- Mutant M42 (the reset value of the read-out mark in the update stage of
  pk_notice) survives unit_notice and is listed in ``dv/mutants_open.list``.
  The mark is read only together with the stage's valid, which the same reset
  clears, so it is believed equivalent. An eqy proof with the update stage left
  unmatched did not close, because the partitions that hold the RAM write port
  see the sweep's done flag as a free input.
- pk_plan fills the delimiter, grant list, kind and last-word fields of the
  burst descriptor with zeros until the window path produces them. At the top
  every arrival is then measured against word 0 of its frame, and energy after
  a burst's lock close word counts as rogue.
- The monitor's events, its pk_range handshakes, the received-burst events and
  the second record read port are not yet connected at the top, and the
  monitor's configuration sits at its reset values.
- pk_mon tracks 32 expected bursts. A descriptor reaches it when the lock-open
  reader of pk_brx takes it, up to 16 bursts ahead, and it stays until the
  later of its lock close plus 384 words and its last word. More than about 16
  bursts within 640 words overflow the list (a checker assertion fires). A
  burst whose reset word lies before the lock open of the burst 16 places
  earlier is not yet known when its first words arrive, so energy in those
  words counts as rogue. Neither case is covered by a test.
- The received-words counters of pk_stat stay at 0 at the top level until
  pk_mon's burst events and the second record read port of pk_map are
  connected. unit_stat covers that path with a model of the frame ring.
- No test drives a statistics counter to its 48-bit saturation, which would
  take 2^31 updates.
