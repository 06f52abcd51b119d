Pakokku-DBA interface specification
===================================

Pakokku-DBA is the upstream burst scheduler of one OLT port of a 25.6 Gb/s TDM
PON. Every frame it turns buffer reports and the SLA tables into a grant map for
the downstream framer, and it drives the burst receiver with strobes placed on
exact words. This document gives everything that can be seen at the ports and
registers of ``pk_top``. It is written so that the reference model and the tests
can be built from it without reading the RTL. Where this document and the RTL
disagree, this document decides which one is fixed.

Every unit of the block is built. The notice queue, the statistics and the
rogue-energy counter are build options (see Build parameters).

Ports
-----

All ports of the scheduler domain are synchronous to ``clk`` (533.33 MHz). The
AXI4-Lite slave and ``irq`` are synchronous to ``s_axil_aclk`` (200 MHz).

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Clock
     - Function
   * - ``clk``
     - in
     - 1
     -
     - scheduler clock, two thirds of the word rate
   * - ``rst``
     - in
     - 1
     - clk
     - synchronous reset of the scheduler domain, active high
   * - ``s_axil_aclk``
     - in
     - 1
     -
     - control clock, 200 MHz
   * - ``s_axil_aresetn``
     - in
     - 1
     - aclk
     - synchronous reset of the AXI slave, active low
   * - ``s_axil_aw*``, ``s_axil_w*``, ``s_axil_b*``, ``s_axil_ar*``, ``s_axil_r*``
     - 
     - addr 12, data 32
     - aclk
     - AXI4-Lite slave (no PROT signals); see Register access
   * - ``irq``
     - out
     - 1
     - aclk
     - level interrupt, OR of FLAGS and IRQ_EN, two aclk stages after the flag
   * - ``s_rpt_tvalid``, ``s_rpt_tready``, ``s_rpt_tdata[63:0]``
     - in/out/in
     - 64
     - clk
     - buffer reports from the framer
   * - ``s_ntc_tvalid``, ``s_ntc_tready``, ``s_ntc_tdata[63:0]``
     - in/out/in
     - 64
     - clk
     - advance notices from the mobile scheduler
   * - ``m_map_tvalid``, ``m_map_tready``, ``m_map_tdata[63:0]``, ``m_map_tlast``
     - out/in/out/out
     - 64
     - clk
     - grant maps to the downstream framer, TLAST on each trailer
   * - ``frame_strobe``, ``frame_strobe_lane``
     - in
     - 1, 1
     - clk
     - marks the cycle holding word 0 of a frame, and its lane
   * - ``phy_meas_valid``, ``phy_meas_word[16:0]``, ``phy_meas_bit[4:0]``, ``phy_meas_lane``
     - in
     - 1, 17, 5, 1
     - clk
     - delimiter arrival measurement, used by ranging and the arrival monitor
   * - ``phy_energy[1:0]``
     - in
     - 2
     - clk
     - energy detect per lane of the cycle, see Arrival monitor
   * - ``brx_reset``, ``brx_reset_lane``, ``brx_profile[1:0]``
     - out
     - 1, 1, 2
     - clk
     - receiver reset strobe with its lane and the expected profile
   * - ``brx_lock_open``, ``brx_lock_open_lane``
     - out
     - 1, 1
     - clk
     - lock window opens
   * - ``brx_lock_close``, ``brx_lock_close_lane``
     - out
     - 1, 1
     - clk
     - lock window closes

AXI4-Stream ports carry no TKEEP, TSTRB, TID or TUSER. The report and notice
ports ignore TLAST and have none.

Build parameters
~~~~~~~~~~~~~~~~

``pk_top`` has three parameters, ``NOTICE_EN``, ``STAT_EN`` and ``ROGUE_EN``,
each 1 by default. The min build sets all three to 0. The ports stay the same in
every build. The CAPABILITY register tells firmware which options are present.
CAPABILITY bits 2:0 read the three parameters, so a unit is present exactly
when its bit is 1. Without the notice queue the notice port accepts every beat
after READY and discards it.

Reset and the RAM sweep
~~~~~~~~~~~~~~~~~~~~~~~

``rst`` resets every register of the ``clk`` domain to its reset value. When
``rst`` falls, every unit clears its RAMs in one sweep of at most 1,024 cycles,
all units in parallel. STATUS.READY is 0 until every sweep has ended. Until
then:

- ``s_rpt_tready`` and ``s_ntc_tready`` are 0;
- ``m_map_tvalid`` is 0 and every strobe output is 0;
- the AXI slave accepts no access (AWREADY, WREADY and ARREADY stay 0).

While ``rst`` is high the same holds from the first ``clk`` edge of the reset
on, except for the AXI slave. The slave learns of ``rst`` through the
synchronizer that carries READY, so it can still accept an access at any of the
first three rising edges of ``s_axil_aclk`` after that ``clk`` edge, but at
none later. Such an access is not applied. In the same way the slave starts
accepting a few ``s_axil_aclk`` cycles after the stream ports open at the end
of the sweep (at most 24 ``clk`` cycles later). After the sweep every table and
context reads as zero, so every ONU and allocation is disabled and the block
sends empty maps (header and trailer only) for each frame it plans.

No flop or RAM needs a power-up value. After ``rst`` has been high and
``s_axil_aresetn`` low for a few cycles of their clocks, every valid, ready and
strobe output and ``irq`` is 0 or 1 in every cycle, whatever state the flops and
RAMs started in. So are BRESP while BVALID is high, RRESP and RDATA while RVALID
is high, TLAST and TDATA while ``m_map_tvalid`` is high, and the lane and profile
outputs of a strobe while it is high. Other outputs can be unknown until the
block first drives them.

We checked this from an all-X start in Icarus Verilog with ``rst`` held for 34
``clk`` cycles and ``s_axil_aresetn`` for 13 ``s_axil_aclk`` cycles, on the full
build only. The runs below are the ones we made.

.. list-table::
   :header-rows: 1

   * - Command
     - Design
     - Cycles checked
     - Result
   * - ``make xcheck`` (in ``bash .ci/run``)
     - RTL
     - 20,000 ``clk``, 7,499 ``s_axil_aclk``
     - pass
   * - ``make xcheck-gate``
     - netlist of ``make synth``
     - 4,000 ``clk``, 1,499 ``s_axil_aclk``
     - pass

The traffic covered register access, table writes and reads, a commit request,
reports and notices (well formed and random) and the first frame strobes. It
did not cover grants or receiver strobes, because the first commit cannot take
effect before frame 8, some 530,000 cycles after reset. The RTL run found no
unknown output. Icarus runs the netlist at under 20 cycles for each second of
processor time, so the netlist run is kept short.

``make gate`` runs the netlist in Verilator under
strobe_short, two-state, with every flop starting at a random value and
``rst`` held at the start. Every map record and receiver strobe matched the
reference model. It checks reset from a random start, not from X.

The RTL in Icarus is optimistic about X (an ``if`` on an unknown condition
takes the ``else`` branch), so the netlist run, whose flops hold X until they
load a known value, is the stricter one. The macro models return random data,
not X, after a cycle without a read. The min build, timing, and the netlist
from X beyond 4,000 cycles were not checked.

Time base
---------

An upstream word is 32 bits and a frame is 100,000 words, numbered 0 to 99,999.
Time advances three words every two ``clk`` cycles. Counting words continuously,
a cycle holds either two word starts (lanes 0 and 1) or one (lane 0), and the
two kinds alternate. Because 100,000 is not a multiple of 3, the position of
word 0 moves from frame to frame in a cycle of three:

.. list-table::
   :header-rows: 1

   * - Phase
     - Cycle holding word 0
     - Lane of word 0
     - Frame length in cycles
   * - A
     - two-word cycle (words 0 and 1)
     - 0
     - 66,666
   * - B
     - two-word cycle (words 99,999 and 0)
     - 1
     - 66,667
   * - C
     - one-word cycle (word 0)
     - 0
     - 66,667

A frame in phase A is followed by one in phase B, then C, then A again.

The **frame cycle** counts from 0 in the cycle that holds word 0 and runs to the
cycle before the next word 0 (66,665 or 66,666). The **frame number** is a
32-bit count that steps in the cycle holding word 0. The lane-0 word of a cycle
that holds word 0 in lane 1 belongs to the previous frame. A **frame tag** is
the low three bits of a frame number. Times inside the block are pairs of frame
tag and word, compared modulo 8.

``frame_strobe`` is high for one cycle, the cycle holding word 0, and
``frame_strobe_lane`` gives the lane of word 0 in that cycle. Both inputs are
registered before they are used, so the block acts on a strobe in the cycle
after it. In the strobe cycle itself the block still runs on the time it was
counting (the flywheel). A report or notice accepted in that cycle, or a
TIME_FRAME read that samples the time in it, gets the flywheel time, and a
cutoff or deadline that the flywheel reaches in that cycle is taken. From the
cycle after the strobe on, time is exactly as if word 0 had been placed in the
given lane of the strobe cycle.

- The first strobe after reset or after a slip aligns the time base: word 0 is
  placed in the given lane of that cycle, and the frame number is set one above
  the flywheel's. When the flywheel reached word 0 in the strobe cycle or in the
  cycle after it, the flywheel's number stands instead. A strobe in lane 1
  means phase B. A strobe in lane 0 is taken as phase A.
- Each later strobe is compared with the flywheel. A strobe in the expected
  cycle and lane is **in place**. Lock (STATUS.LOCKED and the LOCK flag) is
  declared when two consecutive strobes have been in place. A missing strobe
  neither loses lock nor breaks the count of consecutive strobes in place.
- A strobe that is not in place is a **slip**: the time base realigns to it as
  for a first strobe, lock is lost, the SLIP flag is set and the SLIP counter
  counts. A phase C frame aligned as phase A is corrected by the next strobe in
  this way (a slip), after which lock follows two frames later.
- When the flywheel reaches word 0 and no strobe comes in that cycle, the
  MISSING flag is set, the MISSING_STROBE counter counts, and the flywheel
  carries on. Missing strobes are only detected once the time base is aligned.

The alignment, the in-place check and its outcome (the slip with every discard
it causes, lock, or a missing strobe) take effect in the cycle after the strobe,
or after the flywheel's word 0 when no strobe came. That cycle is the first of
the new time, and a strobe in it is judged against the realigned time. An
in-place strobe changes nothing. When the frame number steps at a realign, the
step is seen in the cycle after the strobe, which is frame cycle 1 of the new
frame, so that frame has no frame cycle 0. A CUTOFF or DEADLINE of 0 then
takes effect in frame cycle 1, so the frame still gets its cutoff and deadline.

A slip discards every frame planned before it: maps not yet fully sent are
closed with an abort mark, no strobes fire for those frames, and the next DBA
run after the slip plans normally. A frame discarded before any beat of its
map has been accepted gets one of two outcomes, and a framer must accept
either. If the planner has not yet opened the map, the frame gets no map at
all. If it has, the map is sent as its header and an aborted trailer with a
record count of 0, which counts in MAP_ABORT. For a slip after a cutoff and
before its map is sent, the outcome depends on how far the run has gone. The
DEADLINE flag is not
raised for a discarded frame. Before the first strobe the time base runs
free from frame 0 in phase A, with word 0 in the cycle after the last ``clk``
edge at which ``rst`` is high, and maps are planned against it.

Reading TIME_FRAME returns the current frame number and stores the lane-0 word
and the frame cycle of the same cycle. TIME_WORD and TIME_CYCLE return the
stored values until the next read of TIME_FRAME.

Frame timeline
--------------

During frame N the block plans frame N+2.

.. list-table::
   :header-rows: 1

   * - Frame cycle of frame N
     - Event
   * - 0
     - Frame start. At a superframe start (frame number a multiple of 8) a
       passed commit is swapped in. A superframe start entered by a realign
       swaps it like any other, and that frame is the swap frame.
   * - CUTOFF (50,000)
     - Report cutoff. The frame number N, the active tables and the
       grant-enable vector are latched for the run.
   * - after CUTOFF
     - Reports accepted before the cutoff are applied, then the DBA run plans
       frame N+2. Reports accepted from the cutoff on wait in the FIFO and are
       applied after the run.
   * - DEADLINE (60,000)
     - The map for N+2 must have been delivered. If it has not, the DEADLINE
       flag is set and DEADLINE_MISS counts once.

The check at DEADLINE counts frame N+2 unless the framer accepted the trailer
of its map, without the abort mark, in a cycle before the DEADLINE cycle of
frame N. A trailer accepted in the DEADLINE cycle itself counts as a miss. The
frame counts whether its map is still being sent, is dead, has not been opened
yet, or will never be opened, as after a dropped cutoff. Exactly one frame is checked
in each DEADLINE cycle, so a frame is checked only when the frame that plans it
reaches its DEADLINE cycle:

- Frames 0 and 1 after reset have no planning frame and are never checked.
  From frame 2 on every frame of the free run is checked.
- A frame whose planning frame is ended by a realign before its DEADLINE cycle
  is not checked. The frames discarded by a slip are never counted after the
  slip for this reason, because the slip either ends their planning frame early
  or comes after its DEADLINE.
- A frame whose cutoff is dropped is counted when its planning frame still
  reaches DEADLINE.

Every frame has exactly one cutoff, in the first cycle of the frame whose
frame cycle is at or past the CUTOFF in force in that cycle. Normally this is
frame cycle CUTOFF. A frame entered by a realign has no frame cycle 0, so a
CUTOFF of 0 fires there in frame cycle 1.

The frame in which a commit swaps the banks (the **swap frame**) takes its
cutoff in the first cycle at or past frame cycle ``max(CUTOFF, 2,048)``, with
the new CUTOFF. We hold the cutoff this long because the swap is applied over
many cycles (the ranging unit reads the new entry of every changed ONU into
the EqD update queue), and every unit must plan the swap frame's run from the
new tables alone. The frame before the swap frame still uses the old CUTOFF,
so a commit that raises CUTOFF from 0 gives that frame its cutoff in frame
cycle 0 and the swap frame its cutoff at the new CUTOFF. With a CUTOFF below
2,048 the swap frame's run ends up to 2,048 cycles later than in the other
frames. The commit check therefore measures the deadline span from
``max(CUTOFF, 2,048)``, and the swap frame keeps at least 6,000 cycles between
its cutoff and DEADLINE like every other frame.

The **swap hold** lasts until frame cycle 2,048 of the swap frame. When a
realign ends the swap frame earlier, the hold is counted on in cycles, up to
the cycle that would have been frame cycle 2,048 of the swap frame, and the
frame that the realign enters takes no cutoff before then. That frame takes
its cutoff in the first cycle after the hold if its CUTOFF has passed by then.

The cutoff of any frame also waits while the ranging unit has not yet read the
new entry of every ONU that a swap changed, so no run plans a map on a swap
that is not yet applied. The scan is not proved to end within the swap hold,
so this wait can move a cutoff past it (known issues).

A report counts in the map for N+2 exactly when its transfer was accepted on the
report port in frame N before the cycle of frame N's cutoff (or in an earlier
frame). Accepted means TVALID and TREADY high at a rising edge of ``clk``.

The run takes at most 6,000 cycles after the cutoff with 1,024 backlogged
allocations and an idle framer, so the map ends before the deadline with the
reset values.

A realign can bring a cutoff while the run of an earlier cutoff is still in
progress. That cutoff is kept, and its run starts when the run in progress
ends. When a further cutoff comes while one is kept, the kept cutoff is
dropped and the new one is kept in its place. The frame of a dropped cutoff
gets no run and no map, so nothing is sent to the framer for it. Its pinned grants
count as misses (Misses under Notices). Every drop follows a realign, so the
SLIP flag and counter record it. A report counts in the run of a kept cutoff
when it was accepted before that cutoff, also when an earlier kept cutoff was
dropped.

Once the reports accepted before a cutoff are being applied, that cutoff is
no longer kept, and a cutoff that comes in that time does not replace it. The
earlier cutoff keeps its run, and the new cutoff is kept until that run ends.
The new cutoff always follows a realign, so the earlier run is discarded and
its frame gets no map.

A run plans to its end from what was latched at its own cutoff: the frame
number, the grant-enable vector, and from the active bank the SLA and ONU
tables, POLL, STALE_FRAMES and the profiles with their overheads. A kept
cutoff keeps all of these until its run starts. A realign that enters a
superframe start during a run, or while a cutoff is kept, therefore swaps the
banks for the later cutoffs only. The run of a cutoff before the swap updates
the estimates, the credits and deficits, its history entry, the last grant
frames, S_prev and the rotation from its own tables, also when a slip discards
its map.

The run of a kept cutoff starts up to one run length late, about 4,660 cycles
with 1,024 backlogged allocations (``make test TEST=map_deadline``, README),
and its map is late by as much. Such a map is treated like any late map. If it
has not been delivered by DEADLINE, the DEADLINE flag is set and
DEADLINE_MISS counts, and if it is not delivered by its abort point it is
aborted with the abort mark and counts in MAP_ABORT. A map opened in frame
T-1 or later is sent dead, as given below under the abort point.

With 1,024 backlogged allocations and an idle framer, a realign 40 cycles after
the cutoff of a run gave the map of the kept cutoff complete in frame cycle
8,633 of its frame at CUTOFF 1, later than the smallest DEADLINE the commit
check admits (8,048, which is 6,000 cycles after ``max(CUTOFF, 2,048)``). At
CUTOFF 2,048 with the abort point about 300 cycles after that DEADLINE, the
maps of realigns 40 to 300 cycles into a run were aborted (``make test-long
TEST=realign_deadline``).

A map is **delivered** when the framer has accepted its trailer. The **abort
point** of the map for frame T lies ABORT_LEAD = T_EQ + TX_LATENCY words before
word 0 of frame T. A map not delivered by the abort point is aborted: its
remaining records are not sent, the next beat is its trailer with the abort bit
set and TLAST, and frame T is marked *not sent*. A beat already presented when
the abort point passes stays on the port until it is accepted, so a trailer
presented before the abort point completes the map as delivered. A map that
reaches the head of the queue already past its abort point, or discarded by a
slip, is sent as its header and an aborted trailer with a record count of 0.
If the framer is still accepting that trailer when a slip comes, the frame is
not sent even though bit 59 of the trailer is 0. No strobe fires for a not-sent
frame, and its EqD updates are queued again. ABORT_LEAD must lie after the
deadline, so the commit check refuses T_EQ + TX_LATENCY above
200,000 - 1.5 x DEADLINE - 1 words, and below 1,280 words (the longest strobe
lead of 255 words plus a read-ahead margin).

The burst receiver reads the bursts of frame T from the ring once its map is
delivered, and waits for the map while it is open. It skips frame T when the
frame number is T-1 or later and no open map of frame T is in the ring. With
ABORT_LEAD up to 100,000 words the abort point lies in frame T-1, so a map
opened there could still be delivered after the receiver has passed its frame.
To avoid this, a map follows one rule, taken on the frame number of the cycle
in which the planner opens it:

- A map of frame T opened while the frame number is T-2 (or T-3) is live. It is
  sent whole or aborted at its abort point as above.
- A map of frame T opened at any other frame number, which in practice means
  frame T-1 or later after a late run, is dead. It is sent as its header and an
  aborted trailer with a record count of 0 as soon as it reaches the head of the
  queue, it counts in MAP_ABORT, and no strobe fires for frame T.

We chose this rule over letting the receiver wait until the abort point because
both units see the same frame number in the same cycle, so their decisions
cannot differ. When the receiver skips frame T, the frame number is already
T-1 or later and no live map of T is open, so a map of T opened afterwards is
dead. A live map is open from frame T-2 on, so the receiver waits for it. The one exception is a framer that holds a trailer presented before the
abort point into frame T+2. The map is then delivered, but the receiver has
passed frame T and no strobe fires for it.

The framer must accept a presented beat before the cutoff of frame T+2. The
ring then has a free slot for the map that the planner opens at that cutoff
(frame T+4). A longer hold is not supported: the new map is opened in the slot
that still holds map T, and the end of map T is then taken for the new map
(known issues).

Report format
-------------

One report is one beat on the report port.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 11:0
     - allocation (1,024 and above are out of range)
   * - 23:16
     - ONU that sent the burst
   * - 26:24
     - frame tag of the frame in which the burst arrived (stamped by the framer)
   * - 55:32
     - occupancy in words after the burst's payload (the ONU's queue)
   * - 15:12, 31:27, 63:56
     - reserved, must be zero

A report is validated when it is applied. It is dropped, counted by cause and
sets the RPT_DROP flag when, checked in this order:

1. reserved bits are set (RPT_DROP_RSVD);
2. the allocation is 1,024 or above (RPT_DROP_RANGE);
3. the allocation's SLA entry is disabled (RPT_DROP_DISABLED);
4. the allocation's ONU field differs from the report's ONU (RPT_DROP_ONU);
5. the ONU is not active, that is not in service (RPT_DROP_INACTIVE);
6. the frame tag is not one of N, N-1, N-2 or N-3 modulo 8, where N is the
   frame number in which the report was accepted on the port (RPT_DROP_TAG).

Every accepted beat that passes counts in RPT_ACCEPTED and sets the allocation's
estimate as given under Backlog estimate.

The report FIFO holds 512 reports. When it is full ``s_rpt_tready`` is low and
no report is lost.

Notice format
-------------

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 11:0
     - allocation
   * - 31:16
     - low 16 bits of the target frame number
   * - 48:32
     - demand in words
   * - 15:12, 63:49
     - reserved, must be zero

Notices
-------

A notice asks for a pinned grant of its allocation in one future frame. The
notice queue keeps the demand of every pinned slot for the next 16 frames in a
store of 16 x 32 cells, one cell per (target frame mod 16, slot). At each cutoff
it reads the 32 cells of the frame being planned, turns them into pinned grants
at the slots' offsets, and clears them. Notices that cannot become grants are
counted by cause.

Acceptance
~~~~~~~~~~

A beat is **accepted** when ``s_ntc_tvalid`` and ``s_ntc_tready`` are both high
at a rising edge of ``clk``. ``s_ntc_tready`` is 0 until READY, and after READY
it is 1 in every cycle except the cutoff cycle of each frame and the 31
cycles after it, during which the cells are read out. These are normally frame
cycles CUTOFF to CUTOFF + 31, and otherwise the 32 cycles from the cutoff that
the Frame timeline gives (a swap frame, or a frame that a realign enters
during the swap hold).
``s_ntc_tready`` is driven from flops, and it is low in exactly the cycles
given here, also in a cutoff cycle that a realign brings.
Every accepted beat counts once in NTC_ACCEPTED.

Let N be the frame number of the acceptance cycle. The **first frame still open
for planning** is O = N + 2 when frame N has not yet taken its cutoff and
O = N + 3 when it has. The target frame is taken relative to O from its low 16
bits, as ``d = (target - O) mod 65,536``:

- d from 0 to 15 names frame O + d, which is inside the **horizon**;
- d from 16 to 32,767 lies beyond the horizon;
- d from 32,768 to 65,535 names a frame before O, whose cutoff has passed.

The notice's slot is the lowest-numbered pinned slot of the active table with
EN set and ALLOC equal to the notice's allocation. An accepted notice is checked
in this order and the first failing rule decides its fate:

1. a reserved bit is set, the allocation is 1,024 or above, or no slot owns it:
   NTC_NO_SLOT;
2. d is 32,768 or above: NTC_LATE;
3. d is 16 or above: NTC_HORIZON;
4. otherwise the notice is stored in cell (F mod 16, s), where F = O + d and s is
   its slot.

Store
~~~~~

Each cell holds a demand (17 bits), an allocation and a tag, the low 5 bits of
the frame it was written for. A cell with demand 0 is empty. All cells are empty
after the RAM sweep. A notice for frame F and allocation a meets its cell as
follows:

.. list-table::
   :header-rows: 1

   * - Cell before
     - Cell after
     - Counted
   * - empty
     - demand, a, F
     -
   * - tag F mod 32 and allocation a
     - demand added, saturating at 131,071
     -
   * - tag F mod 32 and another allocation
     - demand, a, F
     - NTC_REASSIGNED (the old content)
   * - another tag
     - demand, a, F
     - NTC_EXPIRED (the old content)

Cells are updated in acceptance order, one notice per cycle, and a notice always
sees every earlier one, also in the next cycle. A notice with demand 0 counts
in NTC_ACCEPTED and changes nothing but an expired or reassigned cell, which it
empties after counting.

Read-out at the cutoff
~~~~~~~~~~~~~~~~~~~~~~

In frame cycles CUTOFF to CUTOFF + 31 of frame N the 32 cells of frame
T = N + 2 are read and emptied, in the slot order that the commit check keeps
with the active bank (enabled slots by increasing OFFSET, then the disabled
ones). The read-out comes after every notice accepted before the cutoff. The
active pinned-slot table, the SLA table and the grant-enable vector latched at
the cutoff are used. A non-empty cell of slot s gives exactly one of these:

1. tag not T mod 32: NTC_EXPIRED;
2. slot s not enabled, or its ALLOC not the cell's allocation: NTC_REASSIGNED;
3. the ONU of the allocation (its SLA ONU field) not in the grant-enable
   vector: NTC_DISABLED;
4. otherwise a **pinned grant** of ``w = min(demand, SIZE)`` words. A demand
   above SIZE also counts in NTC_TRUNCATED, and the rest of it is lost. A slot
   with SIZE 0 therefore only counts the truncation and places nothing.

An empty cell gives nothing and counts nothing. Read-out events are counted by
frame cycle CUTOFF + 48.

A cutoff that a realign brings during a read-out ends that read-out in the
cycle before its own, which starts the read-out of the new frame. The cells of
the earlier frame not yet read stay in the store and count as expired when a
later notice or read-out finds them. The last two or three cells read before
the new cutoff can already be checked against the grant-enable vector latched
at it.

Pinned grants in the map
~~~~~~~~~~~~~~~~~~~~~~~~

A pinned grant of slot s to allocation a of ONU o, whose profile p has overhead
``ovh(p)``, is a **pinned burst** of ``ovh(p) + w`` words starting exactly at
word OFFSET of slot s. Before pass 1 every pinned burst is compared with the
quiet windows of frame T. A pinned burst that shares a word with a quiet window
is dropped and counted in NTC_QW_DROP, and the quiet window stays. A pinned
burst that is kept gives two records, placed among the bursts of the map by
start word:

.. list-table::
   :header-rows: 1

   * - Record
     - Type
     - ONU
     - Profile
     - Allocation
     - Start word
     - Length
   * - pinned burst
     - 3 (burst)
     - o
     - p
     -
     - OFFSET
     - ovh(p) + w
   * - pinned grant
     - 4
     - o
     -
     - a
     - OFFSET + ovh(p)
     - w

The pinned burst gives strobes like any other burst (Burst layout and strobes).
For the run of frame T, the kept pinned bursts set the capacity (Capacity and
the take rule):

- FREE is 100,000 less the words of the kept pinned bursts (overhead included)
  and the words of the quiet windows;
- K counts the kept pinned bursts and the quiet windows;
- ``recs`` starts at 512 less the kept pinned grants less K.

A pinned grant also counts for its allocation in the DBA run:

- in pass 1, after staleness and before step 2, ``est = max(0, est - w)``;
- the history entry of frame T is set to ``tot + w`` instead of ``tot``, and
  LGF becomes the low 16 bits of T when ``tot + w`` is above 0;
- w does not count in ``tot``, so it takes nothing from MAXR, and the
  allocation's grant record (type 2) still carries ``tot`` alone.

An ONU with a pinned burst and DBA grants in the same frame gets separate
bursts. Its DBA grants form one burst placed in sweep order as under Packing,
which is split around the pinned burst like around any other obstacle, and the
take rule charges ``ovh(o)`` for its first DBA grant as usual. The pinned burst
is never merged with DBA grants.

Misses
~~~~~~

.. list-table::
   :header-rows: 1

   * - Counter
     - Offset
     - Event
   * - NTC_ACCEPTED
     - 0x0C0
     - a notice was accepted
   * - NTC_LATE
     - 0x0C4
     - a notice named a frame before the first frame still open
   * - NTC_HORIZON
     - 0x0C8
     - a notice named a frame 16 or more frames after the first frame still open
   * - NTC_NO_SLOT
     - 0x0CC
     - a notice had reserved bits set, or no enabled slot owned its allocation
   * - NTC_REASSIGNED
     - 0x0D0
     - a cell was found owned by another allocation, by a later notice or at
       the read-out
   * - NTC_DISABLED
     - 0x0D4
     - a cell's ONU was not in the grant-enable vector at the read-out
   * - NTC_EXPIRED
     - 0x0D8
     - a cell was found holding another frame's tag, by a later notice or at
       the read-out, or a pinned grant was read out for a cutoff that was
       dropped
   * - NTC_TRUNCATED
     - 0x0DC
     - a cell's demand exceeded its slot's SIZE at the read-out
   * - NTC_QW_DROP
     - 0x0E0
     - a pinned burst met a quiet window and was dropped

Every event except NTC_ACCEPTED is a **miss**. Each miss also counts in
NOTICE_MISS (0x07C) and sets the NOTICE_MISS flag (bit 12). A truncated grant
that is then dropped by a quiet window is two misses. A notice accepted before
its frame's cutoff, inside the horizon, whose slot, owner and ONU are unchanged
at the read-out and whose demand fits SIZE becomes a grant and is never a
miss.

A slip does not change the read-out or its counts. The pinned grants of a run
discarded by a slip leave no record and count as nothing more, except that a
pinned burst meeting a quiet window still counts in NTC_QW_DROP. A cutoff
that a slip skips leaves its cells unread, and they count as expired when a
later notice or read-out finds them.

A cutoff that is dropped while kept (Frame timeline) has its cells read out
and counted as at any cutoff, but its pinned grants are placed in no map. Each
of them counts once in NTC_EXPIRED, and so in NOTICE_MISS, one per cycle from
frame cycle c + 7 of the cutoff that dropped it, where c is the frame cycle of
that cutoff. The count skips every cycle in which the store counts a miss of
its own, so the grants are counted by frame cycle c + 80 unless notices
accepted from frame cycle c + 32 on find cells of another frame or owner,
which delay it by one cycle each. The pinned grants of the cutoff that
dropped it go to its own run.

Resets and the min build
~~~~~~~~~~~~~~~~~~~~~~~~

``rst`` empties the store and clears every count, so notices accepted before it
and not yet granted are lost without being counted. The port holds
``s_ntc_tready`` low until READY, and a beat presented in the first cycle after
``rst`` falls waits until then.

With ``NOTICE_EN`` = 0, ``s_ntc_tready`` is 1 from READY on, every beat is
discarded, no NTC counter counts, and no map carries a pinned burst or a pinned
grant. Pinned slots then only count in the commit check.

Map format
----------

A map is a sequence of 64-bit beats: a header, the records, and a trailer that
carries TLAST. Bits 63:60 of every beat hold its type.

.. list-table::
   :header-rows: 1

   * - Type
     - Record
     - Fields
   * - 1
     - header
     - 31:0 frame number of the planned frame
   * - 7
     - EqD update
     - 59:52 ONU, 21:0 EqD in bits
   * - 3
     - burst
     - 59:52 ONU, 51:50 profile, 33:17 start word, 16:0 length in words
   * - 2
     - grant
     - 59:52 ONU, 49:40 allocation, 33:17 start word, 16:0 length in words
   * - 4
     - pinned grant
     - as grant
   * - 5
     - ranging window
     - 59:52 ONU, 33:17 start word of the grant, 16:0 length in words
   * - 6
     - discovery window
     - 33:17 start word of the grant, 16:0 length in words
   * - 15
     - trailer
     - 59 abort mark, 47:32 record count, 31:0 CRC-32

All other bits are zero. The records of a map come in this order:

1. the header;
2. the EqD update records of the map, at most 8, in the order they were queued;
3. the bursts and the ranging or discovery record in increasing start word,
   each burst record followed by the grant records of its grants in increasing
   start word;
4. the trailer.

The record count is the number of beats between the header and the trailer.
The CRC-32 is the one of IEEE 802.3 (polynomial 0x04C11DB7, reflected input and
output, initial value 0xFFFFFFFF, final XOR 0xFFFFFFFF), computed over the
header and every record sent before the trailer, each beat taken as eight bytes
with bits 7:0 first. It equals zlib's ``crc32`` of those bytes. An aborted map's
trailer has bit 59 set, and its count and CRC cover the beats actually sent.

Maps leave in frame order, one map per planned frame, back to back at up to one
beat per cycle. TVALID does not fall within a map while the map's records are
ready, and TDATA and TLAST are held while TVALID is high and TREADY low.

Burst layout and strobes
------------------------

A burst starting at word S with profile p occupies words S to S + L - 1, where L
is its length. It holds guard (``g``), preamble (``pre``) and delimiter
(``del``) words, then the grants back to back in allocation order. The expected
delimiter word is D = S + g + pre. The overhead of profile p is
``g + pre + del``. Every grant record of the burst starts at
S + overhead + (sum of the earlier grants of the burst).

Each burst gives three strobes, all with their frame and word:

.. list-table::
   :header-rows: 1

   * - Strobe
     - Word
   * - receiver reset, with ``brx_profile`` = p
     - D - RESET_LEAD(p)
   * - lock window open
     - D - OPEN_LEAD(p)
   * - lock window close
     - D + CLOSE_LAG(p)

A word below 0 lies in the previous frame (100,000 added), and a word of
100,000 or above lies in the next frame. A strobe is high for exactly the one
cycle that holds its word, with its lane output giving the word's lane in that
cycle. ``brx_profile`` is valid while ``brx_reset`` is high and zero otherwise.
The profile values used are the ones active when the frame was planned, so a
commit never moves a strobe of a frame already planned. Strobes of one kind
are strictly increasing in time and at least two words apart, because the commit
check requires, for each strobe kind, that the lead of any profile minus the
lead of any other is at most M - 1, where M is the smallest DELIM of the four
profiles plus the smallest GUARD + PREAMBLE of the four profiles.

A strobe whose word has already passed when it is due (after a slip) does not
fire and counts in BRX_LATE. No strobe fires for a frame discarded by a slip or
not sent.

The strobes of the cycle after a realigning frame strobe follow the new time.
That cycle holds one word, word 1 of the new frame after a lane 1 strobe and
word 2 after lane 0, and a strobe on that word fires in it in lane 0. A strobe
that the old count would have reached in that cycle fires at its word in the
new time, or counts in BRX_LATE when the new time has passed it. At a slip that
cycle fires nothing, because its frames are discarded.

Equalized time and ranging
--------------------------

The map's words are in equalized time at the OLT receiver. Every ONU is given an
equalization delay (EqD) in bits so that its round trip plus its EqD equals the
equalized delay T_EQ (32 x T_EQ bits). An ONU applying EqD E answers a grant
whose delimiter word is D with its delimiter at 32 x D - (E_req - E) bits, where
E_req is its required EqD. EqD is at most EQD_MAX bits (at most one frame,
3,200,000 bits).

An EqD update record tells the ONU to apply the value from the map's own frame
on.

Discovery and ranging
~~~~~~~~~~~~~~~~~~~~~

We range ONUs and look for new ones with quiet windows, one window at a time. A
window is a stretch of equalized time in which no other burst is planned. It
holds one grant: a broadcast discovery grant, or a directed ranging grant to one
ONU in MODE 1. Every ONU answers a ranging or discovery grant with EqD 0,
whatever EqD it holds, so its delimiter comes early by its whole required EqD.
Because of this a second ranging of an ONU gives the same EqD as the first.

Window and burst geometry use burst profile 0 (``g0``, ``pre0``, ``ovh0``) for
every window. The answer to a window grant is a burst of ``B = ovh0 + 8`` words
(guard, preamble, delimiter and 8 words of payload), which is also the grant
length. With ``EW = ceil(EQD_MAX / 32)`` words, a window has the length

- ``L = EW + RESP_TIME + B`` for ranging;
- ``L = EW + RESP_TIME + B + DISC_SPREAD`` for discovery.

**When a window is decided.** A window is decided at a cutoff, in the frame N
that plans frame T = N + 2, and only when no earlier window is outstanding. A
window is outstanding from its cutoff until its result is taken. At the cutoff
the candidates are taken in this order, and the first one that exists gets the
window:

1. a retry of the ONU whose last attempt failed, while it has attempts left;
2. the next ONU waiting for ranging, in increasing ONU number, starting after
   the ONU of the last ranging window and wrapping (ONU 0 is the first after
   reset);
3. a pending discovery request.

An ONU is **waiting for ranging** when its MODE is 1 and it is unranged
(state 1), or suspended (state 4). A discovery request becomes pending when
RANGE_CMD.DISC_NOW is written with 1, and when DISC_PERIOD is not 0 and
at least DISC_PERIOD cutoffs have been counted since reset or since the period
last ran out, at which point the count starts again from 0. Cutoffs are
counted only while DISC_PERIOD is not 0. There is at most one pending request,
and it is cleared when its window is decided. The window lengths use the active
values at the cutoff (EQD_MAX, RESP_TIME, DISC_SPREAD, QW_ALLOW, profile 0).

**Placement.** The window opens at word W of frame T and its grant starts at
word ``G = W + EW``, in frame T when G is below 100,000 and at word G - 100,000
of frame T + 1 otherwise. The window covers ``[W, W + L)``, and the part of it
in each frame must stay within QW_ALLOW:

- ``L <= QW_ALLOW``: one part, ``W = 100,000 - L``, all in frame T;
- ``QW_ALLOW < L <= 2 x QW_ALLOW`` and ``L <= 100,000``: two parts,
  ``W = 100,000 - QW_ALLOW``, the first ``[W, 100,000)`` in frame T and the
  second ``[0, W + L - 100,000)`` in frame T + 1. A grant never straddles a
  frame, so when ``G < 100,000 < G + B`` the window moves to
  ``W = 100,000 - EW`` and its grant to word 0 of frame T + 1. It then fits
  only if ``L - EW <= QW_ALLOW``;
- otherwise the window does not fit and is not decided. The candidate stays
  where it is and is tried again at the next cutoff. A discovery window can
  wait this way until a commit changes the settings. A ranging window cannot,
  because the commit check refuses a table with an ONU in MODE 1 whose
  ranging window does not fit (RANGE_FIT).

Each part is a quiet window of its frame for packing (see Packing), and the
second part is taken by the run that plans frame T + 1. A pinned grant that
overlaps a part is dropped as usual.

**Records.** The grant is one record in the map of the frame that holds G, in
time order by its start word among the bursts:

.. list-table::
   :header-rows: 1

   * - Type
     - Fields
   * - 5, ranging window
     - 59:52 ONU, 33:17 start word G (of its own frame), 16:0 length B
   * - 6, discovery window
     - 33:17 start word G (of its own frame), 16:0 length B

An ONU with required EqD E_req answers a window grant with its delimiter at
``32 x (D_r + RESP_TIME + r) - E_req`` bits, where ``D_r = G + g0 + pre0`` and
r is 0 for ranging. A discovering ONU draws r at random from 0 to DISC_SPREAD
words. The map holds no record for the quiet parts themselves.

**Strobes.** A window is strobed as one long burst of profile 0. Its receiver
reset and lock window open are placed as for a burst that starts at W (the
reset ``RESET_LEAD(0)`` words before ``W + g0 + pre0``), and the lock window
closes ``CLOSE_LAG(0)`` words after ``W + L - B + g0 + pre0``, as for a burst of
length B that ends at the window end. A window of two parts gives no close at
the end of frame T and no reset or open in frame T + 1, so the lock window stays
open across the frame boundary. Because the commit check requires CLOSE_LAG(0)
to be at least DELIM(0) + 8, the close lies at or after the window end, and for
a window of two parts always in frame T + 1, however short its second part.

**Measurements.** The PHY reports each delimiter on ``phy_meas_valid`` with its
word of the frame (``phy_meas_word``), its bit offset within that word
(``phy_meas_bit``, 0 to 31) and its lane, in a cycle from 1 to 256 cycles after
the cycle that holds the word. The frame of a measurement is the one of the
most recent occurrence of that word. A measurement is **inside** a window when
its word, counted from word W of frame T across the frame boundary, is in 0 to
L - 1. A window's result is taken 512 cycles after the cycle that holds its last
word, so a measurement given later than 256 cycles after its word can be lost.

**Discovery log.** Every measurement inside a discovery window is written to the
discovery log, in order, with its word of the frame and its bit offset. The log
holds 32 entries. Reading DISC_LOG returns the oldest entry with bit 31 set and
removes it; on an empty log it returns 0. DISC_LOG_LEVEL gives the number of
entries. A measurement that finds the log full is lost, counts in the DISC_OVF
counter (0x0E8) and sets the DISC_OVF flag (FLAGS bit 15).

.. list-table::
   :header-rows: 1

   * - Offset
     - Register
     - Bits
   * - 0x340
     - DISC_LOG
     - 31 valid, 21:17 bit offset, 16:0 arrival word of the frame
   * - 0x344
     - DISC_LOG_LEVEL
     - 5:0 entries in the log
   * - 0x354
     - RANGE_ONU
     - 7:0 ONU of the last ranging failure

**Ranging result.** Let A and b be the word and bit offset of a measurement
inside the window, both counted in the same frame as D_r. The attempt succeeds when exactly one
measurement is inside the window and ``EqD = 32 x (D_r + RESP_TIME) - (32 x A +
b)`` lies in 0 to EQD_MAX. It fails with no measurement inside, with two or
more, or with EqD below 0 or above EQD_MAX. An ONU whose required EqD is exactly
EQD_MAX is therefore ranged, and one bit more fails.

On success:

- the ONU context takes the EqD with state 2 (EqD pending), and the RANGED flag
  (FLAGS bit 16) is set;
- an EqD update record is queued for the ONU ahead of every update that is not a
  ranging result;
- the ONU enters service when the map carrying the record is delivered, and it
  is granted only in maps planned after that (normally from the frame after the
  record's frame). If that map is aborted or discarded, the record is queued
  again, still ahead of other updates, and the ONU stays out of service.

On failure the ONU's failed attempts count up. When they reach RANGE_RETRY (0
counts as 1), the ONU's ranging fails: its state becomes 5 (ranging failed), the
RANGE_FAIL flag (FLAGS bit 10) is set, the RANGE_FAIL counter (0x0E4) counts
once and RANGE_ONU holds the ONU. It stays out of service and is not ranged
again until a swap changes its table entry. Otherwise the ONU is ranged again at
the next window decision (candidate 1 above).

A window is **cancelled** when a slip comes while it is outstanding, when the
map of frame T or (with two parts) of frame T + 1 is not sent, or when a swap
changes the table entry of its ONU. A cancelled window gives no result, counts
no attempt and logs nothing more. A window cancelled by a slip or an unsent
map stops being outstanding at once. One cancelled by a swap stays outstanding
until its result would have been taken. After a slip or an unsent map the ONU
stays waiting, and after a swap it follows its new entry. A cancelled discovery
is not repeated.

**Drift corrections and suspension.** The arrival monitor can suspend an ONU
(state 4, out of service from the next cutoff on) and can queue a drift
correction, a new EqD for an ONU in service. The ONU context takes the new EqD at once, the
update goes into the queue behind the ranging results under the same rules as a
preset update, and the ONU stays in service. A suspended ONU in MODE 1 waits for ranging again. A
suspended ONU in MODE 2 stays out of service until a swap changes its entry.

Backlog estimate
----------------

Each allocation has an estimate ``est`` (24 bits, words) and a grant history of
three entries, one for each value of T mod 3. Entry ``T mod 3`` holds the total
grant and the frame tag of the last run for a frame T that visited the
allocation, that is a run whose grant-enable vector held the allocation's ONU.

- A report for allocation a with frame tag F and occupancy Q, accepted in frame
  N, sets ``est = max(0, Q - H)`` when it is applied. The report's frame is
  ``F' = N - ((N - F) mod 8)``, and H is the sum of the history entries whose
  frame T satisfies ``T - F'`` in 1 to 4 at that time. An entry is known by its
  whole frame however long its ONU was out of service, so a grant planned before
  the ONU left service never counts for a report sent long after it. The
  report also records the low
  16 bits of N as the allocation's last report frame. Reports are applied in
  acceptance order, those accepted before a cutoff before that cutoff's run,
  and the others after the run ends.
- At a swap, the history of allocation a stays live when a is enabled in both
  the old and the new table, belongs to the same ONU in both, and that ONU's
  FIRST and COUNT are the same in both. Otherwise the swap drops a's history,
  and its entries do not count for any later report. With S the frame of the
  swap, the dropped entries are those of frames T below S + 2, and a later
  report is one accepted in frame S or after it. A report accepted before
  frame S counts every entry as if there had been no swap, also when it is
  applied after the swap. The entries in the RAM are not cleared.
- Each DBA run subtracts the frame's grant from the estimate (see DBA run).
- Two reports for one allocation are applied in acceptance order; the later one
  wins.
- In pass 1 of a run for frame N+2, an allocation whose last report frame R
  satisfies ``(N - R) mod 65,536 > STALE_FRAMES`` and ``STALE_FRAMES != 0`` has
  its estimate set to 0. If the estimate was not already 0, the STALE counter
  counts and the STALE flag is set.

SLA, ONU, profile and pinned tables
-----------------------------------

SLA entry (one per allocation, 128 bits, DATA0 holds bits 31:0):

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 22:0
     - FIXED, words per frame, 6 fractional bits
   * - 54:32
     - ASSURED, words per frame, 6 fractional bits
   * - 80:64
     - MAXR, maximum rate, whole words per frame
   * - 95:88
     - WEIGHT, surplus weight (0 takes no surplus)
   * - 103:96
     - ONU
   * - 127
     - EN
   * - others
     - reserved, written as given and read back

ONU entry (one per ONU, 64 bits):

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 21:0
     - PRESET, EqD in bits for preset mode
   * - 33:32
     - MODE: 0 disabled, 1 enabled for ranging, 2 enabled with preset EqD, 3
       refused by the commit check
   * - 37:36
     - PROFILE
   * - 49:40
     - FIRST, first allocation of the ONU
   * - 60:56
     - COUNT, number of allocations (0 to 16)
   * - others
     - reserved, written as given and read back

Profile p (PROFp_A at 0x100 + 8p, PROFp_B at 0x104 + 8p), reset values in
brackets:

.. list-table::
   :header-rows: 1

   * - Register
     - Bits
     - Field
   * - PROFp_A
     - 7:0
     - GUARD words [32]
   * - PROFp_A
     - 15:8
     - PREAMBLE words [64]
   * - PROFp_A
     - 23:16
     - DELIM words [32]
   * - PROFp_A
     - 31:24
     - RESET_LEAD words before the delimiter [80]
   * - PROFp_B
     - 7:0
     - OPEN_LEAD words before the delimiter [8]
   * - PROFp_B
     - 15:8
     - CLOSE_LAG words after the delimiter start [40]

Pinned slot s (PINs_A at 0x200 + 8s, PINs_B at 0x204 + 8s): PINs_A holds OFFSET
(16:0, word of the slot's burst start) and EN (31), PINs_B holds SIZE (16:0,
payload words) and ALLOC (29:20). Pinned slots are used by the notice queue
(Notices). Their sizes already count in the commit check.

ONU modes
~~~~~~~~~

- Disabled: never granted, reports dropped as inactive.
- Enabled for ranging: when a swap changes the ONU's MODE to 1, the ONU leaves
  service with state 1 (unranged) and waits for a ranging window (see Discovery
  and ranging).
- Enabled with a preset EqD: when a swap changes the ONU's MODE to preset or
  changes its PRESET value while in preset mode, the ONU leaves service, an EqD
  update record with PRESET is queued, and the ONU is granted again only in maps
  planned after the map carrying that update was delivered. A swap that leaves
  MODE and PRESET unchanged leaves the ONU's state and EqD alone.

An ONU **in service** is active for report validation. The **grant-enable
vector** is the set of ONUs in service, sampled at the cutoff; only those ONUs
are visited by the run. An EqD update whose map is aborted is queued again at
the back. The update queue holds one entry per ONU, and a newer update for the
same ONU replaces a queued one in its place. A swap that changes the MODE of an
ONU with a queued update to 0 or 1 withdraws that update. Updates from one swap
are queued in increasing ONU number. The ONU context holds PRESET as its EqD from the swap on,
with the state EqD pending until the map is delivered.

Commit check
~~~~~~~~~~~~

Writing CTRL.COMMIT = 1 starts a check of the shadow bank. The rules, checked in
this order, with the reason code kept in REFUSE.REASON and the first failing
entry in REFUSE.INDEX (0 for a rule that names no entry):

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - Rule
   * - 10
     - MODE
     - no ONU has MODE 3
   * - 1
     - ALLOC_RANGE
     - every ONU with MODE not 0 has COUNT at most 16 and FIRST + COUNT at most
       1,024, and no two such ONUs' blocks overlap. INDEX is the lowest such ONU
       that breaks a limit or whose block shares an allocation with the block of
       another one. A block that breaks a limit takes no part in the overlap
       test
   * - 2
     - ALLOC_ONU
     - every enabled SLA entry lies in the block of the ONU named in its ONU
       field, and that ONU has MODE not 0
   * - 3
     - RATE
     - FIXED + ASSURED is at most 64 x MAXR for every enabled entry
   * - 6
     - PROFILE
     - every profile's overhead is at least 4, and for each strobe kind the
       lead spread rule of Burst layout holds. INDEX is the lowest profile
       with an overhead below 4. When every overhead holds, it is the lowest
       profile whose RESET_LEAD, OPEN_LEAD or CLOSE_LAG exceeds the same
       field of another profile by more than M - 1
   * - 12
     - MONITOR
     - the arrival monitor rule below holds (REFUSE.INDEX 0)
   * - 5
     - PIN_FRAME
     - every enabled pinned slot has an enabled SLA entry at ALLOC, and
       OFFSET + SIZE plus the overhead of the profile of that entry's ONU is
       at most 100,000, so the burst ends in its frame. INDEX is the lowest
       slot that breaks either
   * - 4
     - PIN_OVERLAP
     - enabled pinned bursts do not overlap. INDEX is the slot of the first
       burst, with the bursts in increasing OFFSET and equal OFFSETs by slot
       number, that begins before the end of a burst ahead of it
   * - 7
     - TIMELINE
     - DEADLINE - max(CUTOFF, 2,048) is at least 6,000, DEADLINE is at most
       64,000, and ABORT_LEAD is within its bounds (Frame timeline)
   * - 8
     - ADMISSION
     - the admission sum is at most 100,000 words
   * - 9
     - RECORDS
     - the record count is at most 512
   * - 11
     - RANGE_FIT
     - when an ONU has MODE 1, a ranging window of the shadow values fits as
       given under Placement (Discovery and ranging). INDEX is the lowest ONU
       with MODE 1

The **admission sum** is, over the enabled SLA entries of ONUs with MODE not 0:
``ceil((FIXED + ASSURED) / 64)``, plus the overhead of every such ONU that has an
entry with FIXED or ASSURED above 0, plus every enabled pinned slot's SIZE and
overhead, plus ``(P + 1) x OVH_MAX`` for split reserves (P enabled pinned slots,
one quiet window, OVH_MAX the largest profile overhead), plus QW_ALLOW, plus
``POLL_LIMIT x (POLL_WORDS + OVH_MAX)``.

The **record count** is the number of enabled SLA entries with FIXED or ASSURED
above 0, plus P, plus P + 1, plus POLL_LIMIT.

The **arrival monitor rule** bounds how many expected bursts the monitor must
know at once. With M as in the lead spread rule, no burst is shorter than
M + 1 words. Over the four profiles let RL_max be the largest RESET_LEAD,
OL_min and OL_max the smallest and largest OPEN_LEAD and CL_max the largest
CLOSE_LAG. The rule holds when

- ``RL_max - OL_min + 32 <= 16 x (M + 1)``;
- ``OL_max + CL_max + 400 <= 40 x (M + 1)``;
- ``CLOSE_LAG(0) >= DELIM(0) + 8``.

The reset values give 104 against 2,064, 448 against 5,160 and 40 against 40.
The last line keeps the lock close of a ranging or discovery window at or after
the window end (see Discovery and ranging).

A check that passes waits for the next superframe start and swaps the banks one
cycle after it (SWAPPED flag). The check ends at most 2,000 cycles after the
COMMIT write is applied, so a COMMIT write answered at least 2,000 cycles before
a superframe start swaps at that start. The new shadow bank is then refilled from the new
active bank (copy-back, about 1,300 cycles). Copy-back writes the bank that
was active before the swap, so it starts only when no run plans from that bank,
neither the run in progress at the swap nor the run of a cutoff kept across it
(Frame timeline). This can delay copy-back by up to the rest of the run in
progress and one further run. CTRL.COMMIT reads 1 from the write until
copy-back ends. A check that fails clears CTRL.COMMIT, sets the REFUSED
flag and keeps the reason; the active bank does not change.

Writes to the shadow bank (globals, profiles, pinned slots, and table writes
to the SLA and ONU shadow tables) while CTRL.COMMIT reads 1 are not applied,
answer SLVERR and set the SHADOW_WR flag.

DBA run
-------

The run for frame T = N+2 starts when the reports accepted before the cutoff
have been applied. Let ``ovh(o)`` be the overhead of ONU o's profile.

Sweep order
~~~~~~~~~~~

ONUs are visited from the rotating start r: r, r+1, ..., 255, 0, ..., r-1. An
ONU that is not in the grant-enable vector is skipped. Within an ONU, its
allocations FIRST to FIRST + COUNT - 1 are visited in index order, and an
allocation whose SLA entry is disabled is skipped. The sweep is the same in all
three passes. The start r is 0 after reset.

Capacity and the take rule
~~~~~~~~~~~~~~~~~~~~~~~~~~

At the start of the run:

- ``cap = FREE - K x OVH_MAX``, where FREE is 100,000 less the words of pinned
  bursts and quiet windows, and K is the number of obstacles (pinned bursts and
  quiet windows). With nothing pinned and no quiet window, ``cap = 100,000``.
- ``recs = 512 - (pinned grants) - K``.
- ``opened(o) = 0`` for every ONU, ``polls = POLL_LIMIT``.

Every grant of every pass goes through one rule, ``take(o, a, want)``:

- ``ovh_need = opened(o) ? 0 : ovh(o)``; ``rec_need = 1`` if allocation a has no
  grant yet in this frame, else 0.
- If ``want = 0``: grant 0, no cut.
- Else if ``recs < rec_need``: grant 0, **cut**.
- Else if ``cap >= want + ovh_need``: grant ``want``.
- Else if ``cap > ovh_need``: grant ``cap - ovh_need``, **cut**.
- Else: grant 0, **cut**.
- A grant g above 0 sets ``cap = cap - g - ovh_need``, ``recs = recs -
  rec_need`` and ``opened(o) = 1``.

Per allocation state
~~~~~~~~~~~~~~~~~~~~

The DBA keeps per allocation a fixed credit ``fc`` (6 fractional bits, below 1
word after each pass 1), an assured credit ``ac`` (23 bits, 6 fractional) and a
deficit ``dc`` (25 bits, 8 fractional, saturating at 2^25 - 1). All are zero after
reset. ``x >> k`` is a logical shift, ``frac6(x)`` is ``x mod 64``. ``est`` and
``tot`` below are the allocation's estimate and its running total for frame T.
``tot`` starts at 0.

Pass 1, fixed and polling
~~~~~~~~~~~~~~~~~~~~~~~~~

For every allocation in sweep order:

1. Apply staleness (Backlog estimate).
2. ``f = fc + FIXED``; ``want = f >> 6``; ``fc = frac6(f)``.
3. The allocation is **due** for polling when POLL_PERIOD is not 0 and
   ``(T - LGF) mod 65,536 >= POLL_PERIOD``, where LGF is the low 16 bits of the
   last frame in which it had a grant above 0 (0 after reset). If it is due and
   ``polls > 0``, ``want = want + POLL_WORDS`` and the allocation is **polled**.
4. ``g = take(o, a, want)``. If polled and ``g > 0``, ``polls = polls - 1``.
5. ``tot = g``; ``est = max(0, est - g)``.

Pass 2, assured, and classification
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

For every allocation in sweep order, with ``rem = est``:

1. ``x = ac + ASSURED``.
2. If ``rem = 0``: ``ac = frac6(x)``, grant 0.
3. Else ``want = min(x >> 6, rem)``, ``g = take(o, a, want)``, ``est = rem - g``,
   ``tot = tot + g``, and ``ac`` becomes ``frac6(x)`` if ``est = 0``, else
   ``min(x - 64 g, ASSURED)`` if ``g < want`` (a cut), else ``x - 64 g``.
4. Classification, after the grant: ``room = min(est, max(0, MAXR - tot))``. An
   allocation with ``room > 0`` and ``WEIGHT > 0`` is **classified**. It is
   **limited** if ``room x 2^18 < WEIGHT x S_prev`` and **open** otherwise,
   where S_prev is the share of the previous run (0 after reset).
5. Sums over classified allocations: ``W_all`` adds WEIGHT; a limited one adds
   ``room`` to ``L_room``; an open one adds WEIGHT to ``W_open``.
6. At the end of each ONU's allocations: if the ONU has at least one classified
   allocation and ``opened(o) = 0``, ``O_sum = O_sum + ovh(o)``.

Share
~~~~~

After pass 2, with ``C2 = cap``:

- ``all_open = (L_room + O_sum > C2)``.
- ``base = all_open ? C2 : C2 - L_room``; ``W = all_open ? W_all : W_open``.
- ``O_eff = min(O_sum, base >> 1)``; ``num = base - O_eff``.
- ``S = (W = 0) ? 0 : floor(num x 2^18 / W)`` (35 bits, 18 fractional).

``O_eff`` keeps at least half of the remaining capacity for payload when the
overhead of the waiting ONUs would eat it all. Pass 3 then serves the ONUs in
sweep order until the capacity is gone, the first ONU left out is cut, and the
rotation makes it the first of the next run, so each ONU is reached in turn
while its deficit grows. A zero divisor gives a zero share, which makes every
classified allocation open in the next run.

Pass 3, surplus
~~~~~~~~~~~~~~~

For every allocation in sweep order, ``room`` and the classification are
computed again as in pass 2 (same S_prev; every classified allocation is open if
``all_open``):

- Limited: ``want = room``; ``g = take(o, a, want)``.
- Open: ``dc = min(dc + ((WEIGHT x S) >> 10), 2^25 - 1)``; ``want = min(dc >>
  8, room)``; ``g = take(o, a, want)``; ``dc = dc - 256 g``.
- Not classified: grant 0.
- ``tot = tot + g``; ``est = est - g``. If ``est = 0``, ``dc = 0``.
- If ``tot > 0``, LGF becomes the low 16 bits of T.
- History entry ``T mod 3`` (entries 0, 1, 2 at the bit positions given under
  Table window) is set to ``tot`` with frame tag T, for every visited
  allocation, also when ``tot = 0``.

After pass 3, S_prev becomes S.

Rotation
~~~~~~~~

The next run starts at the first ONU, in this run's sweep order, that had a
cut in any pass. If nothing was cut, it starts at ``(r + 1) mod 256``. The
DBA_CUT counter counts runs with a cut.

Grants out
~~~~~~~~~~

An allocation with ``tot > 0`` at the end of pass 3 gets one grant record of
``tot`` words. The frame's grant records never exceed 512.

Packing
-------

With no pinned slot and no quiet window (the current release) the bursts are
placed from word 0 in sweep order: each ONU with at least one grant forms one
burst starting at the first free word, of length ``ovh(o)`` plus its grants,
and the next burst starts right after it. Capacity accounting guarantees that
the last burst ends at or before word 100,000.

With obstacles (pinned bursts and quiet windows), a burst that does not fit
before the next obstacle is split there: the grants that fit stay, the grant
that crosses is cut at the obstacle, and the rest continues in a new burst of
the same ONU (with its own overhead) after the obstacle. A pinned burst starts
exactly at its slot OFFSET. A pinned grant that overlaps a quiet window is
dropped and counted in NOTICE_MISS. A burst is split only when at least one
payload word fits before the obstacle; otherwise it starts after the obstacle.
At most 4 quiet windows are taken per frame.

Arrival monitor
---------------

The arrival monitor compares every delimiter that the PHY reports with the
burst the block expected there. It keeps a drift accumulator per ONU and
corrects the ONU's EqD through the EqD update queue, it suspends an ONU whose
arrival leaves the drift window or whose bursts go missing, and it counts
energy in words where no ONU should transmit.

Expected bursts
~~~~~~~~~~~~~~~

Every burst and every ranging or discovery window of a sent frame is an
**expected burst**. A frame not sent or discarded by a slip has none. Each
expected burst carries the times of its strobes as given under Burst layout
and strobes, with its frame:

.. list-table::
   :header-rows: 1

   * - Time
     - Burst
     - Ranging or discovery window
   * - R, reset
     - D - RESET_LEAD(p)
     - the reset strobe of the window
   * - O, lock open
     - D - OPEN_LEAD(p)
     - the lock-open strobe of the window
   * - C, lock close
     - D + CLOSE_LAG(p)
     - the lock-close strobe of the window
   * - D, delimiter
     - S + g + pre
     - as planned for the window
   * - L, last word
     - S + length - 1
     - the last word of the quiet window

The **lock window** of an expected burst is the words O to C, both included.
Its **extent** is the words R to the later of C and L. Times are compared
with their frames, so a window may cross a frame boundary. A slip drops every
expected burst known at that time, and only frames planned after the slip are
monitored again. A measurement given in the strobe cycle of a slip or later
finds no burst of the frames that the slip discards, and is unmatched.

For every table that the commit check accepts, each expected burst is known to
the monitor before its word O and at least
``16 x (M + 1) - (RL_max - OL_min) - 32`` words before its word R (1,960 with
the reset values), and no expected burst is lost for want of room. The monitor holds 64 expected bursts. It learns each
one soon after the lock open of the burst 17 places earlier and keeps it until
the later of its decision (below) and its last extent word. The arrival monitor
rule of the commit check bounds both spans in bursts of at least M + 1 words.

Measurements
~~~~~~~~~~~~

In a cycle with ``phy_meas_valid`` high, ``phy_meas_word`` (A, 0 to 99,999)
is the word that holds the first bit of a delimiter and ``phy_meas_bit`` (b, 0
to 31) the position of that bit in the word. ``phy_meas_lane`` is not used,
because the word gives its own lane. The PHY reports a delimiter 0 to 256
cycles after the cycle holding its word, so A lies in the frame of that cycle
when A is at or before the cycle's last word, and in the frame before
otherwise. The PHY must report delimiters in the order of their words. One
that reorders them makes honest ONUs count unmatched delimiters and missing
bursts, and they can be suspended at MISS_LIMIT. The monitor takes one
measurement in every cycle and never stalls the PHY.

A measurement is **matched** to the earliest expected burst (by O) whose lock
window holds A and which can still take it. A burst takes one delimiter, its
first. A ranging or discovery window takes any number. No burst or window
takes a delimiter once it has been decided (see Missing bursts), so a
delimiter reported later than the PHY allows can find its burst gone.

A measurement that is not matched is **unmatched**: it counts in
MON_UNMATCHED and sets the UNMATCHED flag.

A measurement matched to a ranging or discovery window is left to ranging and
discovery and has no effect here. For a measurement matched to a burst:

- the burst is **received**. The statistics count its grants as received
  words, and the ONU's run of missing bursts is cleared to 0;
- the arrival error in bits is ``err = (32 x A + b) - 32 x D``, with A - D
  counted across frames. A positive error means the ONU answered late;
- if ``err > DRIFT_WINDOW`` or ``err < -DRIFT_WINDOW`` the ONU is suspended
  with cause 1 (window) and the error is not accumulated;
- otherwise the error is a drift sample of the ONU.

Drift accumulator
~~~~~~~~~~~~~~~~~

Each ONU has a drift sum (16 bits, two's complement, wrapping), a sample
count and a hold bit, all 0 after reset. With ``k`` = DRIFT_THRESH[19:16]
(values above 7 act as 7) and ``N = 2^k``:

- A drift sample of an ONU that is not held adds ``err`` to its sum and 1 to
  its count. A sample of a held ONU is discarded.
- The sample that brings the count to N closes a block with the mean
  ``m = floor(sum / N)`` and holds the ONU. Samples are thus averaged in
  blocks of N, in the order the measurements arrive.
- If ``m > T`` or ``m < -T``, with T = DRIFT_THRESH[15:0], a **correction**
  is made. The ONU's EqD E (as held in the ONU context when the block
  closed) is replaced by ``E - m``, limited to 0 to 4,194,303, and this value
  is queued as an EqD update exactly as for ranging. It goes out in the next
  map with room and applies from that map's frame on.
- The accumulator restarts (sum and count 0, hold ended) a few cycles after
  the close when no correction is made. After a correction it restarts when
  the frame of a delivered map carrying an EqD update for that ONU begins.
  Any EqD update of the ONU (correction, ranging or preset) restarts it in
  this way, held or not.

The sum cannot wrap when ``DRIFT_WINDOW x 2^k`` stays below 32,768, which
firmware must ensure (the reset values give 8,192). Firmware must not lower k
while an ONU is in service, because a block that already holds the new N
samples or more closes only when its 8-bit count wraps, and its sum can wrap.
A correction that finds four corrections already waiting for the update queue
is dropped, and the accumulator restarts as when no correction is made.

The ONU context (table 5 of the table window) shows the sum in bits 47:32,
the missing run in 55:48, the sample count in 63:56 and the hold bit in bit
31. From the close of a block until the accumulator restarts, the sum holds
the block's mean with a count of 0, so a read during the hold after a
correction shows the mean that made it.

Missing bursts
~~~~~~~~~~~~~~

A burst whose lock window closes without a delimiter is decided **missing**
257 cycles after the cycle holding C, in the first cycle whose lane-0 word
lies after C + 384. Ranging and discovery windows are never missing. A
missing burst counts in MON_MISSING, sets the MISS_BURST flag and adds one to
its ONU's missing run (saturating at 255). When the run reaches MISS_LIMIT
exactly, and MISS_LIMIT is not 0, the ONU is suspended with cause 2
(missing).

Suspension
~~~~~~~~~~

A suspension event counts in MON_SUSPEND, sets the SUSPEND flag and loads
MON_ONU with the ONU in bits 7:0 and the cause in bits 9:8. Every event is
counted, including those of an ONU already suspended. The ONU's grant-enable
bit clears and its state becomes suspended (4), so maps planned from the next
cutoff on grant it nothing. Frames already planned keep its bursts, which
still get their strobes and are still monitored. An ONU leaves the suspended
state only through a new swap of its ONU table entry.

Event queues
~~~~~~~~~~~~

The monitor never stalls the PHY, so its events wait in queues for the
ONU-context port: context ops (64 entries), accumulator resets (32) and
suspensions (64). None of them loses an event for any table that the commit
check accepts and any PHY timing allowed above. The bound, over any X cycles:

- Each expected burst gives exactly one op, received or missing, and it is
  queued between the cycle of O and a few cycles after C + 384 words, at most
  ``OPEN_LEAD + CLOSE_LAG + 400`` words apart. With bursts at least M + 1
  words apart, the monitor rule of the commit check limits the ops queued in X
  cycles to ``41 + 1.5 x X / (M + 1)``, and M + 1 is at least 10.
- The ONU-context port takes an op in every cycle except a debug read of table
  5, at most one in 8 cycles because each crosses from ``s_axil_aclk``. When
  pk_range waits too (a swap, ranging results and EqD updates) the monitor is
  served in every second op. Resets go first, and each answer adds at most
  one reset, so the monitor issues at least ``0.2 x X - 4`` ops, the 4 being
  half of the done notices of one frame start (at most 8).
- The op queue therefore holds at most 45 entries, plus 2 for the pair that
  can arrive in one cycle, below its room limit of 62. The reset queue holds
  at most the 8 answers in flight and the 8 done notices, below 30. A
  suspension comes from at most one op of each burst and the queue is emptied
  one entry a cycle, so it holds at most 42.

mon_dense runs a delimiter every 11 words, against the least spacing of 10
words that the rule allows, with PHY delays up to 200 cycles, and a checker
assertion fails on any push without room.

Rogue energy
~~~~~~~~~~~~

``phy_energy[l]`` high reports energy in the word of lane l of the same
cycle, lane 0 first. In a one-word cycle ``phy_energy[1]`` is not used. An
honest ONU that answers up to DRIFT_WINDOW bits early or late starts its
preamble before the extent or sends its last words after it, so the extent is
widened at both ends by the **drift margin** ``m = ceil(DRIFT_WINDOW / 32)``
words, with DRIFT_WINDOW as it is in the cycle of the word. A word with energy
is **rogue** when it lies outside the words R - m to the later of C and L plus
m of every expected burst. A burst dropped by a
slip is dropped with its margin. Each rogue word counts in ROGUE_TOTAL (so it may step by 2 in
one cycle) and sets the ROGUE flag. ROGUE_FRAME holds the rogue words of the
last complete frame. It is loaded when word 0 of the next frame passes, with
the words 0 to 99,999 of that frame, and is 0 until the first frame has
completed. With ``ROGUE_EN = 0`` none of this is built: ROGUE_TOTAL and
ROGUE_FRAME read 0 and the ROGUE flag is never set.

The margin at the start lets a profile use a RESET_LEAD as short as its
PREAMBLE. Without it an ONU early by DRIFT_WINDOW bits would count rogue words
unless RESET_LEAD(p) were at least PREAMBLE(p) + m, which the commit check
cannot enforce because DRIFT_WINDOW is a live register.

Monitor registers
~~~~~~~~~~~~~~~~~

DRIFT_WINDOW, DRIFT_THRESH and MISS_LIMIT have no shadow copy and take effect
at once. MON_ONU holds the ONU and the cause of the last suspension. Their
fields are listed under Register access. Flags 11 (SUSPEND), 13 (ROGUE), 17
(UNMATCHED) and 18 (MISS_BURST) and the counters MON_UNMATCHED (0x0EC),
MON_MISSING (0x0F0), MON_SUSPEND (0x0F4), ROGUE_TOTAL (0x0F8) and ROGUE_FRAME
(0x0FC, read only) follow the rules of Flags and Counters.

Register access
---------------

The AXI4-Lite slave serves one access at a time. A write needs both the address
and the data beat. WSTRB must be 0xF, otherwise the write answers SLVERR and is
not applied. Registers are decoded by address bits 11:2 and bits 1:0 are
ignored, so an access that is not word aligned reaches the register of its
word. An unmapped address reads as 0, and a write to it or to a read-only
register is ignored with OKAY. Every access crosses into ``clk`` through a
four-phase handshake and is applied there.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields and effect
   * - 0x000
     - ID
     - RO
     - 0x504B4442
     -
   * - 0x004
     - VERSION
     - RO
     - 0x00010000
     -
   * - 0x008
     - CAPABILITY
     - RO
     - see text
     - 0 NOTICE_EN, 1 STAT_EN, 2 ROGUE_EN, 23:16 log2 ONUs (8),
       31:24 log2 allocations (10)
   * - 0x010
     - CTRL
     - RW
     - 0
     - 0 COMMIT: write 1 starts a commit, reads 1 while it is pending
   * - 0x014
     - STATUS
     - RO
     - 0x00000002
     - 0 LOCKED, 1 READY, 2 COMMIT pending, 3 active BANK, 4 DBA busy
   * - 0x018
     - REFUSE
     - RO
     - 0
     - 3:0 REASON, 25:16 INDEX of the last refusal
   * - 0x020
     - FLAGS
     - W1C
     - 0
     - 18:0, see Flags
   * - 0x024
     - IRQ_EN
     - RW
     - 0
     - 18:0, one enable per flag, takes effect at once
   * - 0x030
     - TIME_FRAME
     - RO
     - 0
     - 31:0 frame number, and the read snapshots TIME_WORD and TIME_CYCLE
   * - 0x034
     - TIME_WORD
     - RO
     - 0
     - 16:0 snapshot of the lane-0 word
   * - 0x038
     - TIME_CYCLE
     - RO
     - 0
     - 16:0 snapshot of the frame cycle
   * - 0x040 to 0x07C
     - counters
     - RO, write clears
     - 0
     - see Counters
   * - 0x080
     - CUTOFF
     - shadow
     - 50,000
     - 16:0 frame cycle of the cutoff
   * - 0x084
     - DEADLINE
     - shadow
     - 60,000
     - 16:0 frame cycle of the deadline
   * - 0x088
     - POLL
     - shadow
     - 0x0008_1008
     - 7:0 POLL_PERIOD frames, 15:8 POLL_LIMIT, 31:16 POLL_WORDS
   * - 0x08C
     - STALE_FRAMES
     - shadow
     - 64
     - 7:0, 0 disables aging
   * - 0x090
     - QW_ALLOW
     - shadow
     - 0
     - 16:0 words of quiet window allowed per frame
   * - 0x094
     - T_EQ
     - shadow
     - 10,000
     - 16:0 equalized delay in words
   * - 0x098
     - TX_LATENCY
     - shadow
     - 2,000
     - 15:0 framer transmit latency in words
   * - 0x09C
     - EQD_MAX
     - shadow
     - 1,600,000
     - 21:0 bits
   * - 0x0A0
     - RESP_TIME
     - shadow
     - 0
     - 15:0 ranging response time in words
   * - 0x0A4
     - DISC_PERIOD
     - shadow
     - 0
     - 15:0 frames between discovery windows, 0 for none
   * - 0x0A8
     - DISC_SPREAD
     - shadow
     - 0
     - 16:0 random response spread in words
   * - 0x0AC
     - RANGE_RETRY
     - shadow
     - 3
     - 3:0 ranging attempts before a ranging failure
   * - 0x0B0
     - RANGE_CMD
     - WO
     - 0
     - 0 DISC_NOW, a write of 1 requests one discovery window; reads 0
   * - 0x0B4
     - DRIFT_WINDOW
     - RW
     - 512
     - 15:0 bits, an arrival error beyond plus or minus this suspends the ONU
   * - 0x0B8
     - DRIFT_THRESH
     - RW
     - 0x0004_0010
     - 15:0 mean-drift threshold T in bits, 19:16 k, log2 of the samples
       averaged
   * - 0x0BC
     - MISS_LIMIT
     - RW
     - 4
     - 7:0 missing bursts in a row that suspend the ONU, 0 never
   * - 0x0C0 to 0x0F8
     - counters
     - RO, write clears
     - 0
     - see Counters
   * - 0x0FC
     - ROGUE_FRAME
     - RO
     - 0
     - 16:0 rogue words of the last complete frame, a write is ignored
   * - 0x100 to 0x11C
     - PROFp_A, PROFp_B
     - shadow
     - see tables
     -
   * - 0x200 to 0x2FC
     - PINs_A, PINs_B
     - shadow
     - 0
     -
   * - 0x300
     - TBL_CMD
     - RW
     - 0
     - 9:0 INDEX, 18:16 TABLE, 31 WRITE; a write runs the command
   * - 0x310 to 0x31C
     - TBL_DATA0 to 3
     - RW
     - 0
     - staging words of a table entry
   * - 0x320
     - STAT_INDEX
     - RW
     - 0
     - 9:0 allocation, 16 counter (0 granted, 1 received)
   * - 0x324
     - STAT_LO
     - RO
     - 0
     - 31:0 of the selected counter, the read snapshots 47:32 into STAT_HI
   * - 0x328
     - STAT_HI
     - RO
     - 0
     - 15:0 snapshot of bits 47:32
   * - 0x32C
     - STAT_CLEAR
     - WO
     - 0
     - 9:0 allocation whose two counters are cleared, 31 clear all; reads 0
   * - 0x330
     - STAT_STATUS
     - RO
     - 0
     - 0 clear-all sweep running
   * - 0x340
     - DISC_LOG
     - RO, read pops
     - 0
     - 31 VALID, 21:17 bit offset, 16:0 arrival word (lane-free word of the frame)
   * - 0x344
     - DISC_LOG_LEVEL
     - RO
     - 0
     - 5:0 entries in the discovery log (depth 32)
   * - 0x350
     - MON_ONU
     - RO
     - 0
     - 7:0 ONU of the last suspension, 9:8 cause (1 drift window, 2 missing bursts)
   * - 0x354
     - RANGE_ONU
     - RO
     - 0
     - 7:0 ONU of the last ranging failure

Fields and bits not listed read 0 and ignore writes. Shadow registers read back
the shadow value. The active copy is what the scheduler uses, and it changes
only at a swap. RANGE_CMD and the RW registers of the monitor configuration
(DRIFT_WINDOW, DRIFT_THRESH, MISS_LIMIT) take effect at once and are not
refused while a commit is pending. A shadow write of DISC_PERIOD, DISC_SPREAD or
RANGE_RETRY while a commit is pending is refused like every other shadow write.

STATUS.READY is 0 only until the RAM sweep after ``rst`` has ended, and the
slave accepts no access before then. The reset value of STATUS in the table is
therefore the first value read, with READY set.

A DISC_LOG read returns the oldest entry and removes it from the log. With the
log empty it reads 0 and removes nothing. MON_ONU and RANGE_ONU hold
the ONU of the last event of their kind, and are only overwritten by the next
one.

CAPABILITY bits 2:0 read the build parameters NOTICE_EN, STAT_EN and ROGUE_EN,
so it reads 0x0A080007 in the full build and 0x0A080000 in the min build.
With STAT_EN = 0 the five statistics registers read 0 and ignore writes. With
ROGUE_EN = 0, ROGUE_TOTAL and ROGUE_FRAME read 0 and the ROGUE flag never
sets.

Table window
~~~~~~~~~~~~

Table entries are wider than a register, and the RAMs have no write mask, so
entries move whole through four staging registers. To write an entry, firmware
writes TBL_DATA0 to 3 (bits 31:0 in DATA0), then TBL_CMD with WRITE = 1. To read
one, it writes TBL_CMD with WRITE = 0 and then reads the staging registers. The
TBL_CMD write answers once the command is complete. 64-bit entries use DATA0 and
DATA1; a read clears DATA2 and DATA3. A read of TBL_CMD returns INDEX, TABLE and
WRITE of the last command that ran. A command answered SLVERR leaves it
unchanged.

.. list-table::
   :header-rows: 1

   * - TABLE
     - Table
     - Index range
     - Access
   * - 0
     - SLA shadow
     - 0 to 1,023
     - read, write
   * - 1
     - ONU shadow
     - 0 to 255
     - read, write
   * - 2
     - SLA active
     - 0 to 1,023
     - read
   * - 3
     - ONU active
     - 0 to 255
     - read
   * - 4
     - allocation context
     - 0 to 1,023
     - read
   * - 5
     - ONU context
     - 0 to 255
     - read

A command with a TABLE of 6 or 7 or an INDEX out of range, read or write, and a
write command to a read-only table answer SLVERR and do nothing. A read of the
allocation context waits for a gap between DBA passes, so it can take up to
about 1,500 ``clk`` cycles.

A read of a shadow table given while the commit check runs waits for the check
to end, so it can take up to about 2,000 ``clk`` cycles. During copy-back it
waits for a cycle without a copy-back write, and those come in almost every
cycle, so it can take up to about 1,300 ``clk`` cycles. While copy-back waits
for a run that plans from the bank of before the swap, that run reads the
shadow bank, and a read of a shadow table waits for a cycle without a DBA read
of that table, as a read of an active table does below.

A read of an active table, and a write of a shadow table, which reads the
active entry first, wait for a cycle in which the DBA does not read that table.
A read of an active table also waits while copy-back copies that table.
During a run the DBA reads at most 16 SLA entries in a row (one ONU's
allocations) and at most 256 ONU entries in a row (one pass), so the command
takes at most 16 ``clk`` cycles longer on the SLA tables and 256 longer on the
ONU tables than outside a run.

Allocation context entry (read through the window): 23:0 estimate, 39:24 last
report frame, 55:40 last grant frame, then three history entries at 75:56, 95:76
and 115:96, each with the grant in its bits 16:0 and the frame tag in 19:17.
ONU context entry: 21:0 EqD in bits, 26:24 state (0 off, 1 unranged, 2 EqD
pending, 3 in service, 4 suspended, 5 ranging failed), 31 drift hold, 47:32
drift sum, 55:48 missing run, 63:56 drift sample count. Bits not listed in
either context entry read 0.

Flags
~~~~~

FLAGS is write-one-to-clear. Each bit is updated in one statement, next = (flags
and not cleared) or events, so an event in the cycle of the clearing write keeps
its flag.

.. list-table::
   :header-rows: 1

   * - Bit
     - Name
     - Set when
   * - 0
     - MISSING
     - a frame strobe is missing
   * - 1
     - SLIP
     - a frame strobe is out of place
   * - 2
     - DEADLINE
     - a frame's map was not delivered by DEADLINE (Frame timeline)
   * - 3
     - ABORT
     - a map counted in MAP_ABORT
   * - 4
     - REFUSED
     - a commit was refused
   * - 5
     - SHADOW_WR
     - a shadow write came while a commit was pending
   * - 6
     - RPT_DROP
     - a report was dropped
   * - 7
     - STALE
     - an estimate aged out
   * - 8
     - SWAPPED
     - a commit was swapped in
   * - 9
     - LOCK
     - the time base locked
   * - 10
     - RANGE_FAIL
     - an ONU's ranging failed after its attempts (RANGE_ONU names it)
   * - 11
     - SUSPEND
     - an ONU was suspended (MON_ONU names it)
   * - 12
     - NOTICE_MISS
     - a notice or pinned grant was missed, for any cause of Counters
   * - 13
     - ROGUE
     - energy was seen in a word where no burst was expected
   * - 14
     - BRX_LATE
     - a strobe was dropped because its word had passed
   * - 15
     - DISC_OVF
     - a discovery response was lost because the discovery log was full
   * - 16
     - RANGED
     - ranging of an ONU succeeded
   * - 17
     - UNMATCHED
     - a measured arrival matched no expected burst
   * - 18
     - MISS_BURST
     - a lock window closed without a delimiter

Bits 31:19 read 0. ``irq`` is high when any flag is set whose IRQ_EN bit is
also set. It is formed in ``clk`` and synchronized to ``s_axil_aclk``.

Counters
~~~~~~~~

Every counter is 32 bits and saturates at 0xFFFFFFFF. A write of any value
clears it. An event in the cycle of the clearing write is kept, so the counter
then reads 1 (or the step of that cycle, for the counters that can step by more
than 1).

.. list-table::
   :header-rows: 1

   * - Offset
     - Counter
   * - 0x040
     - RPT_ACCEPTED
   * - 0x044
     - RPT_DROP_RANGE
   * - 0x048
     - RPT_DROP_DISABLED
   * - 0x04C
     - RPT_DROP_ONU
   * - 0x050
     - RPT_DROP_INACTIVE
   * - 0x054
     - RPT_DROP_RSVD
   * - 0x058
     - RPT_DROP_TAG
   * - 0x05C
     - STALE
   * - 0x060
     - MAP_SENT, maps delivered
   * - 0x064
     - MAP_ABORT, maps whose trailer was accepted but whose frame is not sent
       (aborted at the abort point, opened dead or discarded by a slip)
   * - 0x068
     - DEADLINE_MISS, frames whose map was not delivered by the DEADLINE of
       their planning frame, whether the map was opened or not
   * - 0x06C
     - MISSING_STROBE
   * - 0x070
     - SLIP
   * - 0x074
     - DBA_CUT
   * - 0x078
     - BRX_LATE
   * - 0x07C
     - NOTICE_MISS, steps by the number of causes in the cycle
   * - 0x0C0
     - NTC_ACCEPTED, notices accepted
   * - 0x0C4
     - NTC_LATE, notice accepted at or after its frame's cutoff
   * - 0x0C8
     - NTC_HORIZON, target frame outside the open horizon
   * - 0x0CC
     - NTC_NO_SLOT, reserved bits set or allocation owns no enabled pinned slot
   * - 0x0D0
     - NTC_REASSIGNED, cell owned by another allocation, found by a later
       notice or at read-out
   * - 0x0D4
     - NTC_DISABLED, ONU not grant-enabled at the cutoff
   * - 0x0D8
     - NTC_EXPIRED, cell holding another frame's demand, found by a later
       notice or at read-out, or a pinned grant of a dropped cutoff
   * - 0x0DC
     - NTC_TRUNCATED, demand above the slot size
   * - 0x0E0
     - NTC_QW_DROP, pinned grant dropped by a quiet window
   * - 0x0E4
     - RANGE_FAIL
   * - 0x0E8
     - DISC_OVF
   * - 0x0EC
     - MON_UNMATCHED
   * - 0x0F0
     - MON_MISSING
   * - 0x0F4
     - MON_SUSPEND
   * - 0x0F8
     - ROGUE_TOTAL, steps by the rogue words of the cycle (0 to 2)

NOTICE_MISS counts every cause (0x0C4 to 0x0E0) of a cycle, so it always equals
the sum of those eight counters as long as none saturates or is cleared alone.
ROGUE_FRAME (0x0FC) is not a counter of this block but the rogue-word count of
the last complete frame, kept by the arrival monitor, and a write does not
clear it.

Flags, counters and STATUS reflect an event at most 8 ``clk`` cycles after it.
``irq`` follows FLAGS and IRQ_EN within 8 ``clk`` cycles plus 3 ``s_axil_aclk``
cycles.

Statistics window
~~~~~~~~~~~~~~~~~

The statistics keep two 48-bit counters per allocation, granted words and
received words. Both saturate at 2^48 - 1 and are 0 after reset.

- Every grant record (type 2) and pinned grant record (type 4) of a delivered
  map adds its length to the granted counter of its allocation. Records of an
  aborted map add nothing, even those sent before the abort.
- Every burst that the arrival monitor matches to a delimiter measurement adds
  the length of each of its grant records to the received counter of the
  record's allocation. A missing burst adds nothing, so the difference of the
  two counters is the words granted but not received.

An update is applied at most 4,096 ``clk`` cycles after its event, the
acceptance of the map's trailer for granted words and the monitor's match for
received words. Updates are applied one at a time in a fixed order, so two
updates of one counter never lose each other.

To read a counter, firmware writes STAT_INDEX with the allocation and the
counter, then reads STAT_LO. That read returns bits 31:0 and copies bits 47:32
into STAT_HI at the same instant, so STAT_LO followed by STAT_HI gives one
consistent 48-bit value. STAT_HI holds the copy until the next STAT_LO read.

A STAT_CLEAR write with bit 31 clear sets both counters of allocation 9:0 to 0.
A write with bit 31 set clears every counter in a sweep of 1,024 ``clk``
cycles, and STAT_STATUS bit 0 reads 1 while the sweep runs. The write answers
when the sweep has started. Updates that fall due during the sweep are held and
applied after it, so they are never lost and never cleared by that sweep. A
read of STAT_LO or a clear of one allocation made during the sweep waits until
the sweep has ended, then runs ahead of the held updates, so such a read returns
0 and its AXI access can take up to about 1,100 ``clk`` cycles. A clear-all written during a sweep waits for it to end and then
starts its own.

Firmware reads and clears and the updates are applied in one order. Where one of
each falls due for the same allocation in the same cycle, the firmware access is
applied first. A read then returns the value without that update, and a clear
leaves the counter holding that update alone. Because an update can be applied
up to 4,096 cycles after its event, a clear or read whose request comes within
that time of an event may or may not include that event's words, but every
record is counted whole or not at all.

With STAT_EN = 0 the statistics are not built. STAT_INDEX, STAT_LO, STAT_HI and
STAT_STATUS read 0, writes to them and to STAT_CLEAR are ignored, and
CAPABILITY bit 1 reads 0.

Resets of one domain
--------------------

``rst`` alone resets the whole ``clk`` domain as described under Reset and the
RAM sweep. Tables, contexts, flags, counters and the time base return to zero
or their reset values and lock must be acquired again. An AXI access that the
``clk`` side has not answered when ``rst`` rises completes with SLVERR (a read
returns 0), and so does an access accepted before the slave has seen ``rst``.
No other access is accepted until the ``clk`` side has left reset and its
sweep has ended.

``s_axil_aresetn`` alone resets only the AXI slave and its half of the
handshake. Registers, tables and scheduling carry on. An access in flight is
either applied whole on the ``clk`` side or not at all, and its response is
lost. After the reset, the slave accepts nothing until the ``clk`` side has
been seen idle after a full synchronizer round trip (about 10 ``s_axil_aclk``
cycles), so the first access after either reset is never answered with the
acknowledge of an older one.

Meeting requests
----------------

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - W1C write to FLAGS and an event of the same flag in the same cycle
     - the flag stays set
   * - Counter clearing write and an event of that counter in the same cycle
     - the counter reads 1
   * - A commit's swap (SWAPPED) and a write clearing SWAPPED in the same cycle
     - SWAPPED stays set
   * - Two reports for one allocation
     - applied in acceptance order; the later estimate wins
   * - A report accepted before a swap frame and still in the report FIFO at
       the swap
     - validated with the SLA entry and ONU state in force when it leaves the
       FIFO, and its H follows the frame of acceptance (Backlog estimate)
   * - A report accepted during a run, for an ONU that enters service when the
       map of that run is delivered
     - validated before or after the delivery (the order is free)
   * - A report accepted exactly at the cutoff cycle
     - it is held and counts in the next frame's run
   * - A shadow write while a commit is pending
     - not applied, SLVERR, SHADOW_WR set
   * - A CTRL.COMMIT write while a commit is pending
     - ignored, OKAY
   * - A table read or write command on the shadow bank during copy-back
     - a write answers SLVERR (pending commit); a read returns the shadow entry
       as far as copy-back has got, so firmware should wait for COMMIT to read 0
   * - A debug read of the allocation context during a DBA run
     - waits for the next gap between passes
   * - A TIME_FRAME read and a frame start in the same cycle
     - the snapshot holds the new frame's number with word and cycle of that
       cycle
   * - A slip during a map's delivery
     - the map is closed with the abort mark
   * - A notice offered in the cutoff cycle
     - not accepted while the read-out runs; accepted from frame cycle CUTOFF
       + 32 on, when a target of N + 2 is late
   * - A notice accepted in frame cycle CUTOFF - 1 for frame N + 2
     - stored and read out at this cutoff, so it is granted
   * - Two notices to one cell in consecutive cycles
     - the demands add; the second sees the first
   * - A commit that reassigns or disables a slot between a notice and its
       cutoff
     - the read-out counts the cell in NTC_REASSIGNED and grants nothing
   * - A notice for the old and one for the new owner of a slot, same frame
     - the later one replaces the cell, the old content counts in
       NTC_REASSIGNED
   * - A notice for O + 15, and one for O + 16
     - the first is stored, the second counts in NTC_HORIZON
   * - ``rst`` with notices stored or in flight
     - all are lost and uncounted, the store is emptied by the sweep
   * - A notice beat in the first cycle after ``rst`` falls
     - waits for READY and is then accepted
   * - A commit's swap and a CUTOFF of 0 or 1, old or new
     - the swap frame takes its cutoff in frame cycle 2,048 with the new
       tables, and the frame before it at its own CUTOFF
   * - A realign within 2,048 cycles of the start of a swap frame, small
       CUTOFF
     - the frame it enters takes its cutoff in the first cycle after the swap
       hold, in the cycle that would have been frame cycle 2,048 of the swap
       frame
   * - A notice accepted within one cycle of a swap
     - its slot may be looked up in either table (the order is free); the
       read-out always uses the table active at the cutoff
   * - A pinned burst and a quiet window on one word
     - the pinned burst is dropped and counted in NTC_QW_DROP
   * - Two measurements in the lock window of one burst
     - the first is matched; the second is matched to a later burst whose lock
       window also holds it, or else is unmatched
   * - A measurement in the overlap of two lock windows
     - matched to the earlier burst if it has no delimiter yet, else to the
       later one
   * - A drift sample and the start of the frame that ends the ONU's hold in
       the same cycle
     - order is free: the sample is either discarded or counted in the new
       block
   * - A drift sample that closes a block while an earlier correction of the
       ONU is still waiting
     - cannot happen, the ONU is held from the correction on
   * - An arrival beyond the drift window and the missing run reaching
       MISS_LIMIT for one ONU at once
     - two suspension events, both counted, MON_ONU holds the one decided last
   * - A statistics update and a STAT_LO read of the same counter in the same cycle
     - the read returns the value without the update, which is applied next
   * - A statistics update and a STAT_CLEAR of the same allocation in the same cycle
     - the clear is applied first and the counter then holds the update
   * - A statistics update during a clear-all sweep
     - held and applied after the sweep
   * - A STAT_LO read or a clear of one allocation during a clear-all sweep
     - waits for the end of the sweep, and a read returns 0
   * - RANGE_CMD.DISC_NOW while a discovery request is pending or a window is
       outstanding
     - one request stays pending, and one discovery window follows
   * - A measurement on the first or the last word of a window
     - inside the window; the words just before and after are outside
   * - A DISC_LOG read and a measurement into a full log in the same cycle
     - the read returns the oldest entry and the measurement is lost and counted
   * - A retry and a waiting ONU or a discovery request at one cutoff
     - the retry goes first, then ranging in ONU order, then discovery
   * - A swap that changes the entry of the ONU being ranged
     - the window is cancelled and counts no attempt
   * - A ranging result or a drift correction for an ONU with an update queued
     - the newer value replaces the queued one; a ranging result moves ahead of
       the other updates
   * - A drift correction and a ranging result or preset update in the same cycle
     - the correction waits (its ready is low) until the next cycle
