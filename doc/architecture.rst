Pakokku-DBA architecture
========================

The scheduler plans frame N+2 during frame N. Reports from the framer update a
backlog estimate per allocation in the allocation context. At the report cutoff
the run starts: the reports accepted before the cutoff are applied, then pk_dba
sweeps the allocations three times and hands every allocation's total grant to
pk_plan, which merges the grants of each ONU into a burst, places the bursts and
writes the map records and the resolved strobe times into the frame ring of
pk_map. pk_map sends the map to the framer, and pk_brx later reads the bursts of
each delivered frame back from the ring and fires the receiver strobes on their
words.

.. code-block:: text

   frame strobe --> pk_tbase --(time, cutoff, deadline)--> every unit

   reports --> pk_rpt --ops--> pk_ctx <--read/write-- pk_dba --grants--> pk_plan
                 |               ^                      ^                  |
                 |               |                      | capacity         | records,
               pk_csr (AXI, tables, flags)              +------------------+ bursts
                 |                                                         v
               pk_range (ONU state, grant enable, EqD updates) ------> pk_map --> map stream
                 ^                                                         |
                 | EqD corrections, suspensions                   ring --> pk_brx --> strobes
                 |                                                         |
               pk_mon <--measurements, energy         expected bursts -----+

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Job
   * - pk_csr
     - AXI4-Lite slave, clock crossing, registers, flags, counters, interrupt,
       shadow and active tables, commit check, swap and copy-back
   * - pk_tbase
     - word accumulator with lanes, frame and superframe counters, flywheel and
       lock, cutoff and deadline pulses, time snapshot
   * - pk_rpt
     - report FIFO, validation, hold at the cutoff and drain before the run,
       grant-enable vector and table bank of each run
   * - pk_ctx
     - allocation and ONU contexts, each behind its own pk_rmw pipeline
   * - pk_dba
     - the three passes, the share divider, credits and rotation
   * - pk_plan
     - free segments, burst merging, placement, strobe time resolution
   * - pk_map
     - frame ring, map serializer with CRC-32, deadline and abort
   * - pk_brx
     - read-ahead of the ring and the strobe queues
   * - pk_range
     - ONU state from the table modes, grant-enable vector, EqD update queue
   * - pk_notice
     - notice store by target frame and slot, read-out into pinned grants at
       the cutoff
   * - pk_notice_off
     - notice port sink while the notice queue is absent
   * - pk_stat
     - granted and received words per allocation, statistics window

Memories
--------

.. list-table::
   :header-rows: 1

   * - Memory
     - Size
     - Wrapper
     - Owner
   * - SLA table, shadow and active
     - 2 x 1,024 x 128
     - pk_ram_1p
     - pk_csr
   * - ONU table, shadow and active
     - 2 x 256 x 64
     - pk_ram_1p
     - pk_csr
   * - commit check start map
     - 1,024 x 17
     - pk_ram_1r1w
     - pk_csr
   * - allocation context
     - 1,024 x 128
     - pk_rmw
     - pk_ctx
   * - ONU context
     - 256 x 64
     - pk_rmw
     - pk_ctx
   * - DBA credits
     - 1,024 x 64
     - pk_ram_1r1w
     - pk_dba
   * - report FIFO
     - 512 x 64
     - pk_fifo
     - pk_rpt
   * - moved bits, one bank per swap
     - 2 x 32 x 32, written one bit at a time
     - pk_ram_1r1w
     - pk_rpt
   * - grant and group FIFOs
     - 512 x 27 and 256 x 32
     - pk_fifo
     - pk_plan
   * - notice store
     - 512 x 32
     - pk_ram_1r1w
     - pk_notice
   * - frame ring records and bursts
     - 4 x 256 x 256 each (4 x 1,024 x 64 and 4 x 512 x 117)
     - pk_ram_tile_1p
     - pk_map
   * - statistics counters
     - 1,024 x 96
     - pk_rmw
     - pk_stat
   * - statistics record and event FIFOs
     - 1,024 x 27 and 512 x 17
     - pk_fifo
     - pk_stat

FIFO forms
~~~~~~~~~~

``pk_fifo`` keeps its words in flops, or in ASAP7 register files through
``pk_ram_1r1w`` with a 4-word prefetch buffer. A FIFO of at least 32 words and
more than 512 bits, and any FIFO above 4,096 bits, uses the register files.
Below that size the prefetch buffer and the output register, which stay in
flops, cost more than the macro saves. The two forms behave the same at the
ports, cycle for cycle.

We compared both forms of every FIFO above 512 bits. Cell area comes from Yosys
mapping onto the ASAP7 RVT slow-corner liberty and macro area from the fake
macros' liberty. The last column replaces each macro's liberty area with its LEF
outline grown by the 2 um placement halo of the flow configuration, because
standard cells cannot use that ring. The smaller FIFOs (at most 16 words or 352
bits) stay in flops.

.. list-table::
   :header-rows: 1

   * - FIFO
     - Size
     - Form
     - Flops (um2)
     - RAM (um2)
     - RAM with halo (um2)
   * - report FIFO, pk_plan grant and group FIFOs, pk_stat record and event
       FIFOs
     - 512 x 64, 512 x 27, 256 x 32, 1,024 x 27 and 512 x 17
     - RAM, unchanged
     - 20,090 for 512 x 64
     - 1,402 for 512 x 64
     -
   * - pk_plan obstacle FIFO
     - 40 x 75
     - flops, now RAM (4 fakeregfile_32x46)
     - 1,841
     - 636
     - 1,145
   * - pk_notice pinned lists (2)
     - 32 x 55
     - RAM (2 fakeregfile_32x46 each)
     - not measured
     - not measured
     - not measured
   * - pk_range_upd queues (2)
     - 256 x 8
     - flops, now RAM (2 fakeregfile_128x64 each)
     - 1,325
     - 622
     - 1,002
   * - pk_range_win discovery log
     - 32 x 22
     - flops, now RAM (1 fakeregfile_32x46)
     - 447
     - 194
     - 321
   * - pk_brx_queue FIFOs (3)
     - 16 x 62
     - flops, unchanged (since V17 in pk_brx_queue itself)
     - 615
     - 407
     - 661
   * - pk_range op queue
     - 16 x 36
     - flops, unchanged
     - 360
     - 234
     - 361

pk_brx_queue keeps its FIFO in flops of its own rather than in ``pk_fifo``,
because the realign of a first alignment compares every slot and drops several
entries at once (Time).

Unit interfaces
---------------

Every unit port is listed in its module header. The protocols between units are
these.

Time
~~~~

pk_tbase publishes in every cycle the frame number ``tb_frame``, the frame
cycle ``tb_fcyc``, the frame number modulo 3 ``tb_mod3`` (a counter that steps
with the frame number), and the words of the cycle: ``tb_l0_tag`` and
``tb_l0_word`` always, ``tb_l1_tag`` and ``tb_l1_word`` when ``tb_l1_valid``.
``tb_frame_start`` is high in the cycle where ``tb_frame`` steps, which is the
cycle holding word 0 (``tb_fcyc`` is 0 there) or a realign cycle that steps the
frame number (``tb_fcyc`` is 1 there). ``tb_sf_start`` is high with
``tb_frame_start`` when the new frame number is a multiple of 8.
``tb_deadline`` is high in the cycle whose frame cycle equals DEADLINE, and a
setting of 0 fires in a realign cycle that steps the frame number. ``tb_cutoff``
compares the frame cycle with CUTOFF by magnitude and is gated by a flag that
is set at the cutoff and cleared at the frame start, so a swap that moves
CUTOFF in frame cycle 1 or a realign that skips frame cycle 0 still gives one
cutoff per frame.

After a swap ``tb_cutoff`` is also held, so that every unit has taken the new
tables and pk_range has read the new entry of every changed ONU into the
update queues before any run starts. The hold has two parts:

- The swap hold lasts until frame cycle 2,048 (``PK_SWAP_HOLD``) of the swap
  frame. pk_csr gives pk_tbase the level ``cfg_swap_wait`` (a passed check
  waits for its superframe start), so a superframe start with that level high
  is the swap cycle. There pk_tbase loads a down-counter (``hold_left_reg``,
  with ``hold_on_reg`` high while it is not zero) that counts cycles, not frame
  cycles. A realign that ends the swap frame early therefore does not end the
  hold, and the frame it enters takes its cutoff no earlier than 2,048 cycles
  after the start of the swap frame. When a realign enters the swap frame
  itself, the swap cycle is frame cycle 1 and the counter starts one lower.
- ``range_swap_busy`` from pk_range holds the cutoff in any frame. pk_range
  registers ``cfg_swap`` or any set bit of ``hold_reg`` into it, so it is high
  from the cycle after ``cfg_swap`` until the scan has read the new entry of
  every changed ONU. pk_tbase registers it once more (``range_busy_reg``). It
  rises inside the swap hold and lengthens the hold only when the scan
  outlasts it (Known issues).

At a CUTOFF of 0 or 1 the cutoff would otherwise come in the swap cycle or just
after it, while pk_range still scans the changed ONUs and ``onu_active``, which
gives the run its grant-enable vector, does not yet show their new state,
pk_notice takes its first read-out slot from the old order, and pk_range_win
computes the window geometry from the old values. A cutoff before the end of
the scan could also start a run while a held update sits at the head of the EqD
queue, and that map would carry no EqD record.

pk_tbase also registers ``tb_cutoff_soon``, the value ``tb_cutoff`` will have
in the next cycle, computed from the next state of the counters, the cutoff
flag and the hold counter, from ``range_swap_busy``, ``cfg_swap_wait_next``
and the shadow CUTOFF that a swap loads. Only the choice between the flywheel
and the realign case depends on ``frame_strobe``, as a final select in front
of the flop. pk_notice drives ``s_ntc_tready`` from this flop, its sweep flag,
``sys_ready`` and the read-out flag, so no compare lies between a flop and the
port. A checker assertion
requires ``tb_cutoff_soon`` to equal ``tb_cutoff`` in every cycle after reset.
``tb_cutoff_taken`` (a cutoff taken in an earlier cycle of this frame) gives
pk_notice the first open frame of a notice. ``tb_slip`` and ``tb_missing`` are one-cycle pulses. ``snap_req``
from pk_csr stores ``tb_l0_word`` and ``tb_fcyc`` of that cycle into
``tb_snap_word`` and ``tb_snap_fcyc``.

pk_tbase registers ``frame_strobe`` and ``frame_strobe_lane`` first, so no
other unit sees a path from those ports except through that flop, with one
exception for pk_brx given below. In the strobe
cycle every output follows the flywheel. In the next cycle the registered strobe
is checked against the flywheel time of the strobe cycle. An in-place strobe
changes nothing. A realign replaces the published time of that cycle with the
one-word cycle that follows word 0 (word 1 of the new frame after a lane 1
strobe, word 2 after lane 0, frame cycle 1) and loads the counters with the
two-word cycle after it. From that cycle on, the time is as if word 0 had been
placed in the strobe cycle. ``tb_slip`` and ``tb_missing`` come in the same cycle as the
check, and lock one cycle later.

The override still costs a select after the realign term, so pk_tbase also
gives the two cases apart. ``tb_fly_last_tag`` and ``tb_fly_last_word`` hold the
last word of the cycle as the flywheel counts it, and ``tb_fly_two`` is high
when the flywheel cycle holds two words. ``tb_realign`` is high in the realign
cycle (the first alignment included), ``tb_realign_lane`` gives the lane of the
strobe, and ``tb_align_tag`` is the tag of the frame it starts. The last word of
a realign cycle is therefore word 1 (lane 1) or word 2 (lane 0) of
``tb_align_tag``, in a one-word cycle. pk_brx compares its queue heads with both
and lets ``tb_realign`` select the result. For the same reason pk_dba adds 2 to
the frame latched at the cutoff one cycle after the latch.

The receiver strobes of the realign cycle itself must follow the new time, and
every strobe port of pk_brx comes straight from a flop, so pk_brx decides them
in the strobe cycle. For this pk_tbase gives the realign of the next cycle
before its strobe register: ``tb_realign_soon`` (``realign_next``, the term
that also selects ``tb_cutoff_soon``), ``tb_realign_lane_soon``,
``tb_align_tag_soon`` and ``tb_slip_soon``. In pk_brx the realign term and
the lane feed the fire flops and the queue state that a realign changes (read
pointer, FIFO count, slot valid bits, head state and the mask of passed
entries), each through a final select between the value of the flywheel and
the values prepared for either lane, so the path from ``frame_strobe`` is a
few gates long. ``tb_align_tag_soon`` comes from registers of pk_tbase, not
from ``frame_strobe``, and feeds the compares themselves.

A queue entry that fires stays in the head one cycle longer, marked done, while
the entry behind it is compared straight from the FIFO. In the strobe cycle of
a first alignment, the only realign that is not a slip, each queue compares
every entry it holds, the head and all 16 FIFO slots, with the word of the
realign cycle and the frame tag of the realign, for either lane. Strobes of
one kind are in time order, so the entries that the new time has passed and
the one on that word are a front run of the queue, and all of them leave at
the realign. The head is emptied and marked done, and the read pointer moves
to the first slot that stays, the only one that follows a slot that leaves or
sits at the read pointer (to the write pointer when none stays). Each slot's
count to the write pointer is ready before the compares, so the new FIFO
count is picked, not added. The entry on the word fires in lane 0 of the realign cycle with its
profile, the passed ones count as late, and the first entry that stays is
compared from the FIFO with the new time in the realign cycle. This is enough
while every strobe up to the realign word is queued by the strobe cycle, not
a read still in flight or unread in the ring, which the checker asserts
(``a_realign_queued``). The queue then holds only the entries behind that word
and refills at one ring read a cycle shared by the three kinds (Known issues).

A late entry is dropped at once: a late head in the cycle it is found late,
and the passed entries of a realign together. Each queue keeps a count of its
drops, and pk_brx grants one queue a cycle, whose count gives one ``ev_late``
pulse, so BRX_LATE counts every drop once, a cycle or more after it. The
passed entries join the count one cycle after the realign, from a mask that
the strobe cycle registers, so the count of the mask is off the path from the
compares.

Table read ports of pk_csr
~~~~~~~~~~~~~~~~~~~~~~~~~~

The active SLA and ONU tables each have one read port shared by several units.
pk_dba has priority and is always served: the data comes on ``sla_rd_data``
(``onu_rd_data``) with ``sla_rd_valid_dba`` (``onu_rd_valid_dba``) exactly 3
cycles after ``dba_sla_rd_en`` (``dba_onu_rd_en``). pk_rpt (pk_range) raises
its enable with an address and holds both until ``rpt_sla_rd_gnt``
(``range_onu_rd_gnt``) is high in the same cycle. Its data comes 3 cycles after
the granted cycle with its own valid. A grant is given only in a cycle where
pk_dba does not read and copy-back is not using the port.

pk_dba reads the physical bank ``run_bank`` that pk_rpt gives for its run, and
every other reader the active bank ``bank_sel``. After a swap the two differ
until the next drain starts, so only the run of a cutoff from before the swap
reads the other bank (Run start). pk_csr_bank sends such a DBA read to the
other RAM of the pair, through the port that serves the shadow side, and holds
``sh_gnt`` low in that cycle. Each read carries its bank down the read
pipeline, so the data still comes 3 cycles later on ``sla_rd_data``
(``onu_rd_data``). The commit is still pending then, so shadow writes are
refused and only window reads of the shadow bank wait.

Copy-back starts at ``cfg_swap`` but first waits (``copy_wait_reg``, part of
``copy_busy``) until ``bank_hold`` from pk_rpt is low, because it writes the
bank that such a run reads. It then reads the active bank in cycles without a
DBA read and writes each entry into the shadow bank as its data returns.
pk_csr_config keeps CTRL.COMMIT at 1 until ``copy_busy`` has fallen for both
tables, so no further commit starts while a run from before the swap remains.

Allocation context
~~~~~~~~~~~~~~~~~~

pk_rpt issues ops with ``ctx_op_valid``, ``ctx_op_addr``, ``ctx_op_code`` and
``ctx_op_arg``; an op is taken when ``ctx_op_ready`` is high. The only op is
``PK_OP_REPORT`` with ``arg[23:0]`` the occupancy, ``arg[26:24]`` the report's
frame tag, ``arg[47:32]`` the low 16 bits of the frame number, ``arg[50:48]``
the history entries to use and ``arg[59:51]`` the frame tag each of them must
hold (entry h in bits 51 + 3h and up). The modify function subtracts the grant
of every entry that is marked and holds its tag, and sets the estimate and the
last report frame as the specification gives.

pk_rpt works out the marks when it validates a report. At each run start
(``rpt_drained``) it shifts the run's frame (the frame latched at the cutoff
plus 2), its history slot and its grant-enable vector (``run_grant_en``) into a
record of the last six runs. For each slot the newest recorded run whose vector
holds the report's ONU is the run that wrote the entry, and the entry is marked
when that run's frame lies 1 to 4 frames after the report's own frame. An entry
whose run has left the record is older than every frame a report can reach, so
the estimate stays exact after any time out of service. Six runs cover the
frames N - 2 to N + 2 with one to spare, because pk_tbase takes at most one
cutoff per frame number. The pk_rpt checker asserts that every run plans a
later frame than the one before it.

The grant-enable vectors tell which runs visited an allocation only while its
SLA entry keeps its EN and ONU and its ONU keeps its block, and a swap can
change all three. At ``cfg_swap`` pk_rpt therefore marks every recorded run
old, also one that starts in that cycle, and keeps the frame number of that
cycle as the swap frame S. An old run counts for a report accepted before S, as
the old tables were in force when it was sent, and for an allocation the swap
kept. For every other report the search leaves the old runs out. A run
recorded after ``cfg_swap`` whose cutoff came before the swap plans from the
old bank (``run_bank`` differs from ``bank_sel`` at the end of its drain), so
it is recorded old as well. A report
accepted before S can still be looked up after the swap, and it is then
validated with the new tables. That outcome differs only for an allocation the
swap changed. The report frame is compared with S modulo 65,536, which is safe
because the old runs leave the record within six runs.

pk_csr finds the kept allocations as firmware writes the shadow tables, since
the commit check reads the shadow bank alone and a check that also read the
active bank would wait behind the DBA port. A write of the SLA or ONU shadow
table first reads the active entry through the window port, which waits for
a cycle without a DBA read, so a write during a run takes longer (Known
issues). The window then writes the shadow entry, or reads it for a read
command, on the shadow port that the commit check also reads. While the check
runs the window waits, and it counts its own read through the three-cycle
read pipeline of the bank, so it takes only the data of that read.

- An SLA write stores a moved bit for its allocation, set unless EN is 1 in
  both entries and the ONU fields are equal. The bit goes to the bank of the
  next swap in pk_rpt, one of two banks of 1,024 bits, written through
  ``moved_wr_en``, ``moved_wr_addr`` (bank in the top bit) and
  ``moved_wr_data``. An allocation that firmware did not write keeps its
  entry, so its bit stays 0 from the sweep.
- An ONU write sets or clears the ONU's bit in a 256-bit vector when FIRST or
  COUNT differ. The swap copies the vector to ``cfg_block_moved`` and clears it.
- The bank of the next swap is swept to zero in the 1,024 cycles after reset
  and after each swap. The table sweep and copy-back hold off the window for
  at least as long, and a commit refuses shadow writes until copy-back ends.

pk_rpt reads both banks as a report leaves the FIFO and picks the bank of the
last swap at d1, where it also takes the ONU's bit of ``cfg_block_moved``
(sampled at the request stage). Its bank bit toggles at ``cfg_swap``, in the
same cycle as the old-run marks, so the pick and the marks change together.
The pk_rpt checker asserts that no moved bit is written to the bank it reads.

Each bank is one fakeregfile_32x46 behind ``pk_ram_1r1w``, used as 32 words of
32 bits. Allocation bits 9 to 5 address the word and bits 4 to 0 the bit in it.
A moved write sets one bit through the write mask (``WR_WIDTH`` of 1), and
``FLOP_BITS`` is 0, so that the banks are tiles and not 1,024 flops each. The
read latency and the hold of the read data until the next read are those of
the flop banks, so the pipeline is unchanged, and d1 picks one of 64 bits
instead of one of 2.

A write leaves the word read in the same cycle undefined, and a word holds the
bits of 32 allocations, so the two banks never share a tile. Writes then reach
only the bank of the next swap, and the word that d1 picks is whole. The one
exception would be a write in the cycle a report is read, followed by a swap
within the few cycles the report takes to reach d1. A commit refuses shadow
writes, so the last moved write before a swap comes before the COMMIT write,
and the commit check alone then takes over 1,280 cycles. The pk_rpt checker
asserts for every report that d1 does not pick a bank whose word was written
in the cycle of its read.

Only the last swap matters. A report accepted in frame S or later has a
report frame of S - 3 or later and counts entries of frames S - 2 and later.
Swaps come at superframe starts, at least eight frames apart, so the runs
before the swap before planned frame S - 7 at the latest. With two swaps
closer than four frames the second would keep the entries the first one
dropped, but that sequence cannot occur.

No run starts between the validation
of a report and its op reaching the RAM, because a run starts only once pk_rpt
has drained. Ops on one entry in consecutive cycles see each other through
forwarding. An op taken in cycle t has reached the RAM by cycle t + 8.

pk_dba raises ``ctx_active`` for the whole run. While it is high pk_ctx takes no
op from pk_rpt (``rpt_op_ready`` is low). ``dba_rd_en`` and ``dba_rd_addr``
give the entry on ``dba_rd_data`` exactly 3 cycles later. ``dba_wr_en`` writes a
whole entry. pk_dba never reads an entry that it has not yet written back, so
there is no forwarding on its port. ``ctx_gap`` is high while pk_dba has no
access in flight between passes; debug reads of the allocation context are
served only while ``ctx_active`` is low or ``ctx_gap`` is high.

ONU context
~~~~~~~~~~~

pk_range issues ``PK_OP_WRITE`` (``arg`` is the whole entry), ``PK_OP_SET_EQD``
(``arg[21:0]``), ``PK_OP_SET_STATE`` (``arg[2:0]``) and ``PK_OP_READ``, and
pk_mon issues ``PK_OP_MON``, both through ``pk_ctx_arb`` with the same
handshake. Each op returns the entry after its modify on ``onu_op_rdata``
with ``onu_op_rvalid``, in op order.

Debug reads
~~~~~~~~~~~

pk_csr raises ``dbg_req`` with ``dbg_sel`` (0 allocation context, 1 ONU
context) and ``dbg_addr`` and holds them until pk_ctx answers with a one-cycle
``dbg_ack`` and the entry on ``dbg_rdata``. pk_csr drops ``dbg_req`` in the
cycle after the acknowledge, because pk_ctx takes a new debug request two
cycles after it. Debug reads go ahead of report and pk_range ops. An ONU
context answer carries only the fields that the specification lists for the
entry, so BLOCK (30) reads 0 there while the entry keeps it for the monitor.

Run start
~~~~~~~~~

pk_rpt marks the FIFO position at ``tb_cutoff``, applies every report before
the mark, waits until the last op has reached the RAM and pk_plan is idle,
and then pulses ``rpt_drained``. That pulse starts pk_dba and pk_plan.
Reports after the mark stay in the FIFO until ``dba_done``.

A realign can bring a cutoff while the run before is still going. pk_rpt keeps
that cutoff (its frame, its frame modulo 3, the number of reports then in the
FIFO, its grant-enable vector and its bank) and starts its drain at
``dba_done``. A cutoff that comes during a drain is kept in the same way, and
the draining cutoff still gets its run. pk_dba latches the run's frame from
``run_frame`` and ``run_mod3`` of pk_rpt at ``run_cutoff``, which pulses when a
drain starts, and not at ``tb_cutoff``, so a cutoff during a run does not
change the frame that run plans. pk_plan latches its frame from ``run_frame``
at ``run_cutoff`` too, and takes it at ``run_start``, which comes after the run
before has closed.

pk_rpt takes the grant-enable vector (``onu_active`` of pk_range) and the
active bank (``bank_sel`` of pk_csr) in the cycle of each cutoff. A cutoff that
starts a drain at once loads them into ``run_en_reg`` and ``run_bank_reg``. A
kept cutoff loads ``kept_en_reg`` and ``kept_bank_reg``, which move to the run
registers when its drain starts. pk_dba reads ``run_grant_en`` for every ONU it
fetches and the tables of bank ``run_bank``, and pk_csr gives it POLL,
STALE_FRAMES and the profiles of that bank (Configuration buses), so a swap or
a further cutoff during a run changes nothing that the run reads. ``bank_hold``
is a register, high while the run (from the start of its drain to ``dba_done``)
or the kept cutoff uses a bank other than ``bank_sel``. It holds copy-back
(Table read ports of pk_csr).

A slip discards the run of every cutoff before it, and a slip in the cycle of
a cutoff counts only for the cutoffs before that one. Because ``run_cutoff``
can come after a newer cutoff, pk_plan keeps a slip flag for the newest
cutoff and one for the cutoff before it, and counts the cutoffs that pk_rpt
has neither started nor dropped (never more than two). At ``run_cutoff`` a
count of two selects the older flag. The flag then collects the slips up to
the end of the observation step, where a set flag discards the run.

pk_rpt keeps one cutoff. A cutoff that comes while one is kept, and not in
the cycle of ``dba_done``, takes its place with its own frame and report
count, and pk_rpt pulses ``cutoff_drop`` in the next cycle so that pk_notice
drops the pinned list of the replaced cutoff (Pinned grants). A cutoff in the
cycle of ``dba_done`` starts the drain of the kept one and is kept itself,
with no drop. The newer cutoff brings its own grant-enable vector and bank
into the kept registers, and pk_range replaces its quiet window list at each
cutoff, so the run of the newer cutoff gets nothing of the dropped frame.
pk_dba and pk_plan latch their frame only at ``run_cutoff``, which the
dropped cutoff never gives. The window that pk_range placed for the dropped frame is
cancelled by the slip before the newer cutoff, like any window of a
discarded frame, also when that slip comes before pk_range places it (Quiet
windows).

Capacity and grants
~~~~~~~~~~~~~~~~~~~

After ``run_start`` pk_plan pulses ``cap_valid`` once with ``cap_free_words``
(FREE), ``cap_obstacles`` (K) and ``cap_pinned`` (pinned grants). pk_dba starts
pass 1 after it. In pass 3 pk_dba sends one beat per visited allocation:
``gnt_valid`` with ``gnt_onu``, ``gnt_alloc``, ``gnt_words`` (the total, which
can be 0), ``gnt_prof`` (the ONU's profile), ``gnt_first`` on the ONU's first
visited allocation and ``gnt_last`` on its last. There is no backpressure.
``dba_done`` pulses once after the last beat.

Pinned grants
~~~~~~~~~~~~~

pk_notice sends the pinned grants of frame T on the ``pin_*`` port of pk_plan,
one beat per grant in offset order, after the read-out that starts at
``tb_cutoff``. The last step of a read-out marks its beat with ``pin_last``, a
grant beat when that step gives a grant and a beat of zero words when it gives
none, so an empty list is a single beat of zero words. Each step then gives at
most one beat, and a read-out that starts right after another, or cuts one
short, does not meet it at the list input. With ``PIN_WAIT`` set (the notice queue built)
pk_plan waits for that beat however late it comes, and without it pk_plan
treats a list that shows no beat within 4 cycles as empty. pk_plan passes every
pinned burst it keeps (one that meets no quiet window) to pk_dba on
``pin_kept_valid`` with the allocation and the words, before ``cap_valid``.
pk_dba keeps those in a 32-entry table with one entry per allocation. Two
enabled slots owned by one allocation can both give it a grant in a frame, so a
grant whose allocation is already in the table, or is in the load one cycle
ahead, is added to that entry. The loads use the lookup comparators, because
they end before pass 1. pk_dba looks each visited allocation up in the passes
that need it: in pass 1 the words come off the estimate, and in pass 3 they are
added to the history entry. The passes never overlap, so one bank of 32
comparators serves both, fed from stage R in pass 1 and from stage E in pass 3.
Either way the words arrive two cycles after the allocation.

Each list has a FIFO bank of its own, 32 x 55 (``pk_fifo``), and pk_plan
reads the banks in turn, moving on after a beat with ``pin_last``. At most two
lists wait at once: the list of the run in progress or about to start, and the
list of the kept cutoff. A new list takes the other bank from the newest one,
which its run has emptied, and the pk_notice checker asserts that it is empty.
When ``cutoff_drop`` comes, the drop flag rides with the first step of the
newer read-out. When that step reaches the cell stage, every beat of the
dropped list is in its bank or in the push stage. pk_notice then clears the
bank through the FIFO's reset, discards the beat in the push stage, and keeps
the bank for the newer list. Each grant beat of the dropped list goes to a
count that gives one NTC_EXPIRED event per cycle, in cycles in which the cell
stage gives no miss of its own. From the pulse to the clear pin_valid stays
low while pk_plan faces the bank being cleared, so a run that starts during
a drop sees only the newer list. Each read-out step carries the tag of its
own frame, so the last steps of a read-out that a cutoff cuts short still
read their own row.

The notice pipeline has five register stages: accept, slot match, classify
and RAM read issue, RAM read, cell update. The cell update writes in the cycle it reads
the RAM output, and the writes of the two cycles before are forwarded, which
covers every younger op to the same cell. The 32 read-out steps enter the
accept stage in the cutoff cycle and the 31 after it, while ``s_ntc_tready`` is
low, so they follow every earlier notice and no notice can fall between them.
A read-out step reads the ONU of its slot in the classify stage, for the
grant-enable lookup, and EN, ALLOC, SIZE, OFFSET and the profile in the RAM
read stage, by the slot in its cell address. Notices do not use these fields.

Pinned-slot table
~~~~~~~~~~~~~~~~~

pk_csr holds the pinned-slot table in flops, as a shadow and an active copy,
and copies the commit check's slot order and each slot's ONU and profile into
the active bank at the swap. We looked at every reader of the active table to
find state that could move to a RAM or go away:

- The notice slot match compares a notice's allocation with EN and ALLOC of
  all 32 slots in one cycle, at one notice per cycle. These 352 bits are read
  in parallel.
- The read-out reads one slot per cycle, in the stored order, for 32 cycles
  after the cutoff. OFFSET, SIZE, the ONU and the profile are read only there.
- pk_dba does not read the table. Its own 32-entry table holds the kept
  pinned grants of one run and is searched by allocation once per cycle.

The read-out fields could live in a RAM copied from the new table after the
swap, since the swap hold leaves 2,048 cycles before the first read-out on the
new table.
At 32 entries (60 bits with the slot number) such a RAM stays under the 4,096
bits at which the RAM wrappers change from flops to macros, so it would still be
built from flops and would save nothing. An allocation-indexed RAM in place of
the slot match would need 1,024 entries, a copy at every commit and a clear of
the old owners. We kept the table in flops and removed the
logic around it that was not needed:

- pk_dba looked every allocation up twice, with two comparator banks and two
  select trees. One lookup now serves both passes.
- pk_notice carried the slot fields of a read-out step through two register
  stages that did not use them. They are now read one stage before the cell
  update. The active table changes only at a frame start, and a read-out never
  spans one, so the values are the same.

The figures below were taken on each unit alone with ``yosys`` (0.69):
``synth -flatten -top <unit>`` then ``stat`` for the generic cells and flops,
and for the area ``dfflibmap`` and ``abc -D 1875`` with the ASAP7 RVT
slow-corner libraries, then ``stat -liberty``. The RAM macro of pk_notice has
no area in these figures.

.. list-table::
   :header-rows: 1

   * - Unit
     - Figure
     - Before
     - After
   * - pk_dba_pin
     - generic cells
     - 5,590
     - 3,646
   * - pk_dba_pin
     - flops
     - 999
     - 978
   * - pk_dba_pin
     - area (um\ :sup:`2`)
     - 656.0
     - 577.6
   * - pk_notice
     - generic cells
     - 12,728
     - 13,273
   * - pk_notice
     - flops
     - 2,882
     - 2,788
   * - pk_notice
     - area (um\ :sup:`2`)
     - 1,979.7
     - 1,950.1

The generic cell count of pk_notice grows, with fewer ``$_MUX_`` cells and more
gates, because ``abc`` builds the moved selects differently. The mapped area
is smaller. pk_dba_pass gains a 10-bit select for the lookup. The pk_dba_pin
figures after include the adder that sums the grants of one allocation.

What was left, and why:

- pk_csr keeps 1,440 shadow flops of the table and 1,926 active flops, which
  add the order, the ONU and profile of each slot and the count (as counted
  after ``synth``). The commit check keeps its own order, ONUs and profiles.
  The reserved bits of the 64-bit slot registers are constants and
  ``yosys`` removes them, so the 2,048-bit ``cfg_pinned`` bus costs no flops
  beyond its 1,440 real bits. The active copies of the order, ONU and profile
  are needed because every check rewrites the check's own, also one that is
  refused.
- ``cfg_pin_count`` has no reader in pk_top. Synthesis of the top removes it.
- The two pinned grant lists in pk_notice (FIFOs of 32 x 55 bits) are now the
  largest state of pk_notice. A beat could carry the slot number in
  place of OFFSET, the allocation, the ONU and the profile if pk_plan read
  those from the active table, but that needs the table to stay unchanged
  until pk_plan takes the list, which we have not shown for a run after a
  slip.

Records and bursts
~~~~~~~~~~~~~~~~~~

pk_plan pulses ``map_open`` with ``map_tag`` and ``map_frame`` (frame T) when
the run starts, then sends the records of the map in their final order without
header and trailer on ``rec_valid`` and ``rec_data``, and one burst descriptor
per burst, in time order, on ``burst_valid`` and ``burst_data``. ``map_close``
pulses after the last record. There is no backpressure. EqD updates are pulled
from pk_range with ``eqd_valid`` and ``eqd_ready`` right after ``map_open``,
at most 8, and become the first records.

The burst descriptor is ``PK_BURST_W`` (117) bits wide. Word fields are
18-bit two's complement offsets from word 0 of frame T.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 17:0
     - reset word
   * - 35:18
     - lock open word
   * - 53:36
     - lock close word
   * - 55:54
     - profile
   * - 63:56
     - ONU
   * - 81:64
     - expected delimiter word D
   * - 91:82
     - index of the burst's first grant record in the slot
   * - 96:92
     - number of grant records
   * - 98:97
     - kind (0 burst, 1 pinned burst, 2 ranging window, 3 discovery window)
   * - 116:99
     - last word of the burst or window

Frame ring
~~~~~~~~~~

pk_map keeps four slots, slot ``T mod 4`` for frame T. ``slot_state`` has two
bits per slot: 0 empty, 1 planned and not yet delivered, 2 delivered (strobes
may fire), 3 dead (aborted or discarded by a slip). ``slot_tag`` has the frame
tag and ``slot_bursts`` the burst count of each slot. A slot is freed once its
map has left the send queue and ``tb_frame`` is two or more frames past the
slot's full frame number. The rule is applied in every cycle, so a slip cycle,
a frame entered by a realign and a map sent late all free their slot. A burst
of slips can take ``tb_frame`` many frames past a map still queued, whose tag
may then equal that of a frame pk_brx seeks, so from two frames behind a slot
shows as empty on ``slot_state`` even while its map is queued. A trailer taken
in the cycle of a slip ends its map as dead. pk_brx reads burst
descriptor ``ring_rd_index`` of slot ``ring_rd_slot`` on ``ring_rd_data``
exactly 2 cycles after ``ring_rd_en``, and the data is held until the next
read. pk_brx reads delivered slots only. ``done_valid`` pulses once per map
with ``done_tag`` and ``done_aborted``.

The record half of the ring has a second read port for pk_stat. pk_stat holds
``stat_ring_rd_en`` with ``stat_ring_rd_slot`` and ``stat_ring_rd_index`` until
``stat_ring_rd_gnt``, and the record is on ``stat_ring_rd_data`` exactly 2
cycles after the grant, for at least that one cycle. The serializer has
priority and reads one row for every four records, so a request waits at most
a few cycles.

Each slot of each ring is one one-port macro of 256 rows of 256 bits. A
record row holds four records (record i in row i / 4, bits 64 x (i mod 4) and
up), and a burst row holds two descriptors (bits 0 to 116 and 117 to 233). We
gather the records and descriptors of the open map in registers and write each
row whole, once, when its last lane arrives. ``map_close`` writes the partial
last row of both rings in the same cycle, so the map counts as closed only
once every row is in the macro. No write mask and no read-modify-write are
needed.

The serializer starts a map once it is closed (or at once when it is to be
sent aborted), so it never reads a slot that pk_plan is still writing. Rows
go into two row buffers by row parity, and a row is read while the other
buffer is still being sent. Row 0 is read in the cycle the map starts, so at
full ``m_map_tready`` a map leaves at one beat a cycle from header to
trailer.

The writer always wins the macro. A row write to a slot holds a pk_stat read
of the same slot for that cycle, and the serializer's read as well, although
the serializer never reads the open slot. Bursts need no such rule, because
pk_brx only reads delivered slots and pk_plan only writes the open one. A
flush (abort point, slip or dead slot while the serializer is in the body)
drops the buffered rows and any row read in flight, so the next map never
starts on a row of the flushed one.

The ring macros are placed with ``pk_ram_tile_1p`` (kind 2) rather than
through ``pk_ram_1p``. The area pick of ``pk_ram_1p`` would take two
fakeram_256x128 per slot, whose liberty area is the same within 0.1 um2 but
which take more room once each has its placement halo, and the serializer
needs the one-cycle read of the bare macro to keep its row buffers at two.

Arrival monitor
~~~~~~~~~~~~~~~

pk_brx hands every burst descriptor that its lock-open reader takes from the
ring to pk_mon on ``exp_valid``, ``exp_data``, ``exp_tag`` and ``exp_slot``.
That reader covers every burst of every delivered frame once and in time order,
up to 16 bursts ahead of the lock-open strobe, and it is flushed by a slip, so
the feed needs no reader of its own and leaves the strobe timing alone. There
is no backpressure.

pk_mon converts the offsets into frame tag and word and keeps the bursts in a
list of 64 entries, in time order. The reset, lock open, lock close and extent
end times, the ONU and the kind of each entry are held in flops, because every
entry compares them in every cycle. The delimiter time, frame tag, slot, grant
list and a copy of the ONU only leave the list with a match, so they are placed
in a 64x64 register file. It is read at the picked entry and gives these fields
in the next cycle, the cycle in which the received-burst event and the error
stage need them. The decision point is the lock close plus 384 words and is
not stored: the oldest undecided entry compares its close with the time less
384 words. The list relies on the commit check for its order: the reset, close
and extent end times of successive bursts never decrease, so entries are
decided and retired only at the two ends.

The list size and the feed come from the monitor rule of the commit check. We
count in bursts, each at least M + 1 words long, so any n successive
delimiters span at least n x (M + 1) words, whatever the profiles.

- Look-ahead. The lock-open queue of pk_brx holds its head and 16 entries
  read or in flight, so burst k is read within a few cycles after the lock
  open of burst k - 17 fires. From that read to a live entry in the list is
  about 11 cycles (arbiter, ring read, two load stages, the fresh mask), and
  the energy path compares a word two cycles after its own cycle. The first
  line of the rule leaves 32 words for this, with one burst of slack for the
  second part of a window.
- Size. At most 17 entries wait for their lock open, plus the second part of
  a window. An entry whose lock has opened stays until its decision, at most
  ``OPEN_LEAD + CLOSE_LAG + 384`` words and a few words of pipeline after its
  lock open, or until its last word, after which the next burst starts. The
  second line of the rule keeps these entries at 41 or fewer, so 64 entries hold
  every table that the commit check accepts. mon_dense fills the list to the
  figure it prints on the shortest profile the rule takes.
- Compares. Every entry compares in parallel. A window of a few entries at
  the head would not hold every table the rule accepts, because bursts do not
  overlap but their lock windows and decisions do. A delimiter reported 256
  cycles late can belong to an entry behind all those closed in the 384 words
  before it, and energy can belong to an entry behind all those whose extent
  has ended and that wait for their decision. With bursts of 11 words both
  are about 35 entries, and a window would need the 41 open entries.

An honest ONU can be up to DRIFT_WINDOW bits early or late, so its energy may
lead or trail an extent by the drift margin ``m = ceil(DRIFT_WINDOW / 32)``
words. Each entry compares the energy word plus m with its reset time and the
energy word less m with its extent end, so the margin costs one add and one
subtract per lane and no extra list entries. Lane 1 always holds the word after
lane 0 (see Time), so its compares reuse those of lane 0 with one equality
each: the reset may also equal the lane-1 word plus m, and the extent end must
differ from the lane-0 word less m. Once an entry retires, its extent
end is kept in one register, which covers the words after it because extents
never decrease. The register is dropped two frames later, before its frame tag
could wrap. In the cycle an entry retires it has left the live mask, so its
own extent end is compared in that cycle as well.

The leading margin only counts once the entry is live. By the look-ahead above
an entry is live at least ``16 x (M + 1) - (RL_max - OL_min) - 32`` words
before its reset word, so energy up to m words early is inside the widened
extent whenever m is at most that figure.

Measurement and energy pass one pipeline, one input a cycle:

- stage 0 registers the inputs with the time of their cycle;
- stage 1 gives the measured word its frame tag;
- stage 2 compares the measured time with every lock window and each energy
  word with every extent, in parallel, and registers the hit vectors;
- stage 3 takes the earliest eligible entry from the head (a burst without a
  delimiter yet, or a window), marks it, and decides the oldest undecided entry
  against the lane-0 time of the same input cycle, so a delimiter reported
  within 256 cycles is always seen before its burst is decided;
- stages 4 and 5 form the error in bits and compare it with the drift window.

A missing burst and a received burst decided in the same cycle are queued as
ONU context ops in that order (the missing one is the earlier burst). The op,
reset and suspension queues (``pk_mon_queue``, two pushes a cycle) hold 64, 32
and 64 entries, sized from the bound under Event queues in the specification.
The reset queue is in flops. The op and suspension queues keep their even and
odd entries in two 32x46 register files, so the two pushes of a cycle always
go to different files. Both files read the row of the next head in every
cycle, so the head is on their outputs when it is needed. A push into the next
head is read in the cycle of its own write, which the register file leaves
undefined, so that entry is given from a register for one cycle. The
monitor keeps its per-ONU state in the ONU context through ``pk_ctx_arb``,
which merges its ops with those of pk_range onto the one op port of pk_ctx in
round robin and routes each answer back in order.

``PK_OP_MON`` (7) is the only op of the monitor. Its argument holds the error
in bits 15:0, k in 18:16 and the flags SAMPLE (24), MISS_INC (25), MISS_CLR (26)
and RESET (27). The ONU context fields used are DRIFT (47:32), MISS (55:48),
COUNT (63:56), HELD (31) and BLOCK (30). The modify step is the combinational
module ``pk_mon_op``, which pk_ctx instantiates for this op code:

.. code-block:: text

   result = entry
   result.BLOCK = 0
   if SAMPLE and not entry.HELD:
       sum   = entry.DRIFT + arg.ERR               (16 bits, wrapping)
       count = entry.COUNT + 1                     (8 bits)
       if count == 2^k:
           result.DRIFT = sum >>> k                (arithmetic)
           result.COUNT = 0
           result.HELD  = 1
           result.BLOCK = 1
       else:
           result.DRIFT = sum
           result.COUNT = count
   if MISS_INC and entry.MISS != 255: result.MISS = entry.MISS + 1
   if MISS_CLR: result.MISS = 0
   if RESET: result.DRIFT = 0, result.COUNT = 0, result.HELD = 0

An answer with BLOCK set carries the mean of the block that just closed and
the ONU's EqD. pk_mon then either queues the correction to pk_range
(``mon_eqd_valid``, ``mon_eqd_ready``, ``mon_eqd_onu``, ``mon_eqd_value``, the
new EqD) and leaves the entry held, or issues a RESET op. pk_range answers with
``eqd_done_valid`` and ``eqd_done_onu`` when the frame of a delivered map
carrying any EqD update of that ONU begins, and pk_mon resets the entry.
Suspensions go to pk_range on ``mon_suspend_valid`` and ``mon_suspend_onu``,
which clears the grant enable and sets the state to suspended. A held entry
ignores samples, so the few cycles between a closed block and its RESET cannot
start a new block.

Received bursts go to pk_stat as ``rx_valid`` with ``rx_onu``, ``rx_tag``,
``rx_slot``, ``rx_first`` and ``rx_count``, the burst's grant records in the
ring. With ``ROGUE_EN = 0`` the energy compares and the rogue counters are not
generated.

ONU state
~~~~~~~~~

pk_range keeps ``onu_active`` (in service now), which report validation uses
and pk_rpt takes at each cutoff as the run's grant-enable vector (Run start),
and ``grant_en`` (``onu_active`` sampled at ``tb_cutoff``) for the read-out of
pk_notice. At ``cfg_swap`` it reads the ONU table entries whose bit in
``cfg_onu_changed`` is set and updates their state. pk_csr sets that bit only
when the swap changes the ONU's MODE, or its PRESET while MODE is preset. A
change of PROFILE, FIRST or COUNT alone leaves the bit clear, so an ONU in
service is never put back through its preset by an unrelated commit.

EqD updates wait as ONU numbers in two FIFOs, one for ranging results and one
for the others. Both share a two-cycle fetch of the value, which takes the
ranging FIFO first, and each has an output buffer of four entries. The values are kept in a RAM, and every write to it is
carried into a fetch or buffer entry of the same ONU, so a newer value for a
queued ONU takes the place of the old one. A swap that changes a queued ONU
holds that ONU (``hold_reg``) until the scan has read its new entry. A held
entry is fetched as usual but is neither sent nor dropped at the buffer head,
so it and every entry behind it wait there. The read then releases it with the
new PRESET, or withdraws it when the new MODE is not preset. pk_tbase takes
no cutoff while a hold bit is set (Time), so the run of every cutoff after a
swap finds each held entry released, and a held head does not shorten its map.

Quiet windows
~~~~~~~~~~~~~

pk_range offers pk_plan one window list per cutoff on ``qw_valid``,
``qw_start``, ``qw_words``, ``qw_last`` and ``qw_info`` (the ``PK_QWI_`` fields:
kind, ONU, whether the part holds the window start, its end and the grant, the
grant word and the answer length). An empty list is one beat of no words, and
pk_plan waits for the list before it counts the obstacles.

pk_range holds a single list, and each cutoff replaces it, so the list on
offer always belongs to the newest cutoff. A run that starts after a newer
cutoff has come (pk_plan still counts a waiting cutoff, or a cutoff comes in
the cycle of ``run_start``) must not take it, or the run of that cutoff waits
for the list of the cutoff after it and every later map comes a frame late.
pk_plan therefore gives such a run an empty list of its own and holds
``qw_ready`` low for it. A newer cutoff can only come there after a slip, so
that run is always discarded.

pk_plan writes the ranging or discovery record when the placement reaches a
part that holds the grant, and one descriptor per part with the absent
strobes set to ``PK_BD_NONE``.

The window geometry depends only on the active globals and profile 0, so
pk_range recomputes it for both kinds in a free-running pipeline, one carry
chain a stage, and the cutoff only selects. The candidate ONU comes from two
priority encoders over 16 groups of 16 of the waiting vector (from the last
ranged ONU up, and from 0), two cycles after the cutoff. The EqD is formed from
the measured offset into the window with one subtract and a shift, so no divide
is needed. Ranging results have their own queue and output buffer, served ahead
of the other updates.

The decision of a cutoff is taken three cycles after it. A slip in those
cycles, or in the decision cycle itself, has already discarded the frame, so
pk_range_win keeps it in ``slip_seen_reg`` and drops the window as it is taken.
The decision stands, so a discovery request is cleared and the next search
starts after the ONU, but no window is outstanding, no attempt is counted and
pk_plan gets the decision as an empty beat. A slip in the cycle of the cutoff belongs to
the time before it and does not drop the window.

Configuration buses
~~~~~~~~~~~~~~~~~~~

``run_profiles`` holds profile p in bits ``64p+63:64p`` with the ``PK_PRF_``
fields, and ``cfg_pinned`` slot s in bits ``64s+63:64s`` with the ``PK_PIN_``
fields. ``cfg_pin_order`` lists the enabled slots in increasing OFFSET, 5 bits
each, then the disabled ones, and ``cfg_pin_count`` the number of enabled ones.

pk_csr_config copies POLL, STALE_FRAMES, the profiles and OVH_MAX into its
``old_*`` registers at the swap. The ``run_*`` outputs (``run_poll_period``,
``run_poll_words``, ``run_poll_limit``, ``run_stale_frames``, ``run_profiles``
and ``run_ovh_max``), which pk_dba and pk_plan read, give these copies while
``run_bank`` differs from ``bank_sel`` and the active values otherwise. One
copy is enough, because the commit waits for copy-back and copy-back for
``bank_hold``, so no second swap can come before such a run ends. pk_range
takes profile 0 of the active bank on ``cfg_prof0`` for the window geometry,
and pk_rpt takes ``bank_sel`` on ``cfg_bank``.

Commit check
~~~~~~~~~~~~

pk_csr_check reads the shadow bank once per commit. It takes four cycles on the
profiles, then passes over the 256 ONU entries, the 1,024 SLA entries and twice
over the 32 pinned slots, each pass issuing one read or step per cycle. It ends
with the timeline rule and the admission and record sums. Each rule keeps its
first failure as the entries stream by, and the verdict picks the rule of
highest priority at the end.

pk_csr_check holds the sequence, the read ports and the verdict. The rules sit
in four blocks of their own, each stepped by a one-hot decode of the sequence
state:

.. list-table::
   :header-rows: 1

   * - Module
     - Rules
     - Results used by the other blocks
   * - pk_csr_check_profile
     - PROFILE, MONITOR
     - overhead of each profile, OVH_MAX
   * - pk_csr_check_table
     - MODE, ALLOC_RANGE, ALLOC_ONU, RATE
     - rate, overhead and record sums, the lowest ONU with MODE 1, each SLA
       entry as it passes
   * - pk_csr_check_pin
     - PIN_FRAME, PIN_OVERLAP
     - pinned slot count and burst sum, the pin order
   * - pk_csr_check_budget
     - TIMELINE, ADMISSION, RECORDS, RANGE_FIT
     - end of the split and poll sums, ABORT_LEAD

The start map is a 1,024 x 17 ``pk_ram_1r1w`` indexed by allocation. The entry
at a marked ONU's FIRST holds a start bit, a duplicate bit, and the COUNT, ONU
and profile of the longest block that begins there (the lowest ONU on equal
counts), so the walk measures overlaps against the furthest end. The lowest ONU
at a shared FIRST is the one that wrote the entry first, and it is flagged for
ALLOC_RANGE one stage after the second write. The ONU pass
reads the entry at each ONU's FIRST one stage after the ONU entry arrives and
writes it back two stages later. The two writes still in flight are forwarded to the read,
because the wrapper returns no data for a read beside a write of the same
entry. The SLA pass reads the entry of each allocation beside its SLA entry and
writes zero to it in the next cycle, so the map is zero again when the check
ends. A check never stops part way except by ``rst``, and after ``rst`` a sweep
writes zero to every entry. The sweep takes 1,024 cycles like the table sweeps
of pk_csr, so no COMMIT write can be applied before it has ended.

The pin pass ranks the slots by enable, OFFSET and slot number. In each step
the slot in the pipeline is compared with all 32 slots, and every slot that
sorts behind it counts up. The ranks form a permutation, so the next 32 cycles
write each slot into its place of the order (``cfg_pin_order``). The overlap
walk then runs the pin pipeline a second time in that order and compares the
OFFSET of each enabled burst with the end of the burst ahead of it.

The refusal indices follow what the passes compute. For ALLOC_RANGE, the ONU
pass flags every ONU that breaks a limit and every ONU whose FIRST is already
marked, and the SLA pass flags both ONUs of each block that begins inside the
block reaching furthest so far. Every ONU whose block overlaps another is
flagged by one of these, so the lowest flagged ONU is the lowest one that
overlaps. For PIN_OVERLAP, the first burst in OFFSET order that begins before
the end of any burst ahead of it also begins before the end of the burst
just ahead, so the walk's first hit is that burst.

The ranging window rule (RANGE_FIT) runs in the three timeline cycles. The ONU
pass keeps the lowest ONU with MODE 1, and the window length L, EW + B and
QW_ALLOW + EW are formed from the shadow EQD_MAX, RESP_TIME, QW_ALLOW and the
overhead of profile 0, as pk_range_win forms them from the active values.

.. list-table::
   :header-rows: 1

   * - Step
     - Cycles
   * - profiles
     - 4
   * - ONU pass, with drain
     - 265
   * - SLA pass, with drain
     - 1,033
   * - pin pass, order, overlap walk
     - 103
   * - timeline and ranging window fit
     - 3
   * - split and poll sums, P enabled pinned slots
     - P + 2 to 256
   * - totals and verdict
     - 6

The longest check (POLL_LIMIT of 255) ends 1,670 cycles after the COMMIT write
is applied.

We reduced the check's own state without changing a refusal or the cycle bound.
The start and duplicate bitmaps (2,048 flops, with their 1,024-way write decoders
and read muxes) became two bits of the start map, which already used 8 macros
of 64 bits for its 15-bit entry. A 1,024 x 1 RAM on its own would not have
saved anything, because the wrapper builds arrays of up to 4,096 bits from flops.
The 32-slot odd-even sort kept its own copy of every key, slot number and burst
end, and the pin pass kept the burst ends as well (1,984 flops in all). Ranking
needs only 32 counters of 5 bits and the order itself, and the burst ends are
formed again on the second walk.

The figures below are from Yosys on pk_csr_check alone (``read_slang`` of the
unit and the RAM wrapper with the macros as black boxes, ``synth -top
pk_csr_check``, ``stat``). Cells are Yosys generic gates. Both were measured
while the check was still one module, before its rule blocks were split off.

.. list-table::
   :header-rows: 1

   * - pk_csr_check
     - Cells
     - Flops
     - Macros
   * - with bitmaps and odd-even sort
     - 34,346
     - 5,399
     - 8 fakeregfile_128x64
   * - start map bits and ranking
     - 15,067
     - 1,797
     - 8 fakeregfile_128x64

The order and the second walk add 32 cycles to the check. We left these
as they are:

- The ONU, profile and allocation enable of each pinned slot (352 flops) and
  the order (160 flops) are outputs that pk_csr copies in the swap cycle, so
  they must be held in flops.
- The 32 rank counters are updated together in every step of the pin pass.
- The 32-bit sums and the up to 256-cycle loop that forms the split and poll
  terms by repeated addition are small, and the loop stays well inside the
  bound.
- The start map uses 17 of the 64 bits of its macros. Two entries per word
  would halve its 8 macros, but the ONU pass would then write back a
  neighbouring entry as well and the SLA pass would read two allocations per
  word. We have not done this.
- The 2,048-bit pinned table and the profiles come from the shadow registers of
  pk_csr and are not state of the check.

Statistics
~~~~~~~~~~

pk_stat keeps the two 48-bit counters of an allocation side by side in one
1,024 x 96 entry of a ``pk_rmw`` pipeline. Every change to the table is an op
of that pipeline, so a firmware read, a clear and the updates of one entry are
applied in issue order with forwarding, one op per cycle. The op select takes,
in this order, the clear sweep, a firmware request, a received-words update and
a granted-words update. The modify step adds a 17-bit length to one 48-bit half
and saturates, a clear writes zeros, and a read writes nothing and answers with
the half that its modify step sees.

Granted words come from the map stream itself. pk_stat watches the accepted
beats of ``m_map``, puts each grant and pinned grant record (allocation and
length) into a 1,024-entry FIFO and counts them. The trailer closes the map
into a small map FIFO with that count and its abort mark. The release side
then takes exactly that many records and passes them on as updates, or drops
them when the map was aborted. The stream is the exact definition of a
delivered map, and this path needs no port of pk_map. Two maps of 512 grants
fit in the FIFO, and a map is at least a frame after the one before it, so the
FIFO cannot fill.

Received words come from pk_mon's received-burst events (``rx_valid``,
``rx_slot``, ``rx_first``, ``rx_count``). An event FIFO of 512 entries holds
them while pk_stat reads the burst's grant records back from the frame ring
through the second record read port of pk_map (``stat_ring_rd_en``,
``stat_ring_rd_slot``, ``stat_ring_rd_index``, held until
``stat_ring_rd_gnt``, data 2 cycles after the grant). A read is requested only
when an 8-entry record FIFO has room for it and for the reads in flight. Until
pk_mon and that port are connected, the top level ties ``rx_valid`` and the
grant low, so the received counters stay at 0.

The sweep after reset and each clear-all write zeros to one entry per cycle.
During a sweep the updates wait in their FIFOs. A firmware request that comes
during a sweep is taken after it, ahead of the waiting updates.

Common cells
------------

The RAM wrappers ``pk_ram_1r1w`` and ``pk_ram_1p`` read with a latency of
exactly 2 cycles: the macro or flop array stage, then an output register inside
the wrapper, so users can put logic right after ``rd_data``. A read of an
address written in the same cycle returns undefined data (random bits in
simulation), so every user forwards its own writes. Arrays of up to 4,096 bits
are flops. Larger ones are tiled from the ASAP7 fake macros with the smallest
total area, depth tiles selected by the upper address bits and the row select
registered ahead of the output mux. ``pk_ram_1r1w`` takes the flop limit as the
parameter ``FLOP_BITS``, which ``pk_fifo`` and the moved bits of pk_rpt set to
0 so that they are always tiled.

Writes of ``pk_ram_1r1w`` are whole words unless ``WR_WIDTH`` is set to a
smaller power-of-two part of ``WIDTH``. The write address then has the slice
number in its low bits, and the wrapper writes that slice through the write
mask of the register files, or through per-bit enables in flops. The read side
is unchanged. Whole-word writes, and ``pk_ram_tile_1r1w`` for users that place
tiles themselves, tie the mask to all ones.

``pk_ram_1r1w`` with ``REQ_REG`` set registers the write and read requests in
front of the array instead of registering the read data behind it. The latency
stays at 2 cycles and reads and writes keep their order, but ``rd_data`` is
valid only in that cycle and comes from the row mux. No unit sets it at
present.

.. list-table::
   :header-rows: 1

   * - Logical size
     - Macros
   * - 1,024 x 64 and 1,024 x 128, 1R1W
     - 8 and 16 fakeregfile_128x64
   * - 256 x 64 and 512 x 64, 1R1W
     - 2 and 4 fakeregfile_128x64
   * - frame ring, 4 x 256 x 256 for records and 4 x 256 x 256 for bursts, one port
     - 8 fakeram7_256x256, one per slot and ring
   * - 1,024 x 128 and 256 x 64, one port
     - 4 fakeram_256x128 and 1 fakeram_256x64
   * - moved bits of pk_rpt, 32 x 32, 1R1W with writes of 1 bit
     - 1 fakeregfile_32x46 per bank

The simulation models of the macros in ``rtl/common/macros`` are ours, written
from the macros' liberty and LEF views. Synthesis reads the liberty views
instead.

``pk_fifo`` is a show-ahead FIFO that streams one word in and one out per
cycle. In its RAM form a 4-word prefetch buffer hides the read latency. A
buffer slot is taken when its RAM read is issued, so a word pushed while the
RAM is empty goes straight into the buffer behind the reads in flight, and
``out_valid`` is high exactly when ``count`` is not zero, as in the flop form.

``pk_rmw`` is the read-modify-write pipeline of the context tables. It takes
one op per cycle, never stalls and leaves the modify step to its user, which
is combinational logic between ``mod_data`` and ``mod_result``. An op issued in
cycle t reads the RAM in t, is shown on the early port in t+2, is modified in
t+3 and is written in t+4 when ``op_write`` was set. Every write still in
flight is forwarded, so ops on one entry in consecutive cycles see each other.
The entry on the early port is exact except behind a writing op on the same
entry one cycle ahead, where it is that op's entry before its modify step and
the modify port shows the modified copy a cycle later. A user can register
values computed from the early port and use them in the modify step, because
every stage advances each cycle.

The external ports share the RAM with the pipeline. An external read returns
raw RAM data on ``rd_data`` 2 cycles later and must not coincide with
``op_valid``. An external write takes the write port ahead of the pipeline and
must not coincide with a pipeline write. An external write is not forwarded to
an op whose modify step is in the same cycle or the one after, so users keep
external writes away from ops on the same entry.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Stage
     - Meaning
   * - ``op_valid``, ``op_addr``, ``op_write``, ``op_info``
     - in
     - issue
     - op, whether it writes back, and user bits (``OP_W``) carried along
   * - ``ext_rd_en``, ``ext_rd_addr``
     - in
     - issue
     - external read
   * - ``rd_data``
     - out
     - issue + 2
     - RAM read data of either read
   * - ``ext_wr_en``, ``ext_wr_addr``, ``ext_wr_data``
     - in
     - any
     - external write
   * - ``early_valid``, ``early_info``, ``early_data``
     - out
     - issue + 2
     - op and its forwarded entry for early work
   * - ``mod_valid``, ``mod_addr``, ``mod_write``, ``mod_info``, ``mod_data``
     - out
     - issue + 3
     - op and its exact forwarded entry
   * - ``mod_result``
     - in
     - issue + 3
     - modified entry, same cycle
   * - ``res_valid``, ``res_addr``, ``res_write``, ``res_info``, ``res_data``
     - out
     - issue + 4
     - op and modified entry, written in this cycle

``pk_hs_src`` and ``pk_hs_dst`` form the four-phase crossing of the AXI slave.
The payload changes only while no request is in flight and is sampled only
on ``take``, and the response is sampled only in the ``done`` cycle, so
neither side resets those data registers. After a reset of the source side alone, the source accepts no
new request until it has seen the synchronized busy and acknowledge levels low
after a full round trip. After a reset of the destination side alone, the
destination takes no request for 16 cycles, so a source that still saw the old
acknowledge can finish first.

The SDC bounds every path between ``clk`` and ``s_axil_aclk`` to one ``clk``
period without clock latency and drops the hold checks between them. Only the
inputs of the synchronizers and the payload (address, write data and write
flag towards ``clk``, the response towards ``s_axil_aclk``) cross, and the
payload then settles at least one ``clk`` cycle before the synchronized
request or acknowledge is seen. The exceptions are set between the clocks
because synthesis names the payload flops after the ports they drive, so a
new crossing must be reviewed in the RTL, as STA will not flag it.

Design choices
--------------

A few choices go beyond the original plan of the block:

- The commit check bounds, for each strobe kind, how far the leads of the four
  profiles may differ. Strobes of one kind then stay in time order and at least
  two words apart, so pk_brx keeps one simple queue per kind instead of a
  sorting queue.
- The abort point of a map lies T_EQ + TX_LATENCY words before its frame, not
  the longest strobe lead, because a map that arrives later cannot be obeyed by
  the ONUs (review case S5).
- pk_rpt stores the frame of acceptance with each report in the FIFO, so the
  tag check and the last report frame do not depend on how long a report
  waits.
- The moved bits of pk_rpt are two register-file tiles, one per bank, rather
  than a field of the SLA shadow entry set by the compare in pk_csr. The field
  would show in the entry that firmware reads back, and it would reach pk_rpt
  with the SLA lookup at d3, after the search of the recent runs. Both banks
  in the rows of one fakeregfile_64x64 would cost more area than two
  fakeregfile_32x46, and the writes of the next bank would make the word read
  for the last bank undefined.
