  localparam int SWAP_EQD_ONUS = 65;
  localparam int SWAP_EQD_PRESET = 20000;  // PRESET of ONU n is this plus n
  localparam int SWAP_EQD_DRIFTER = 5;
  localparam int SWAP_EQD_LATE = 100;  // bits, from the drifter's burst of frame 15 on
  localparam int SWAP_EQD_MOVED = 64;
  localparam int SWAP_EQD_MOVED_PRESET = 27064;
  localparam int SWAP_EQD_PASSES = 4;
  int swap_eqd_delay[SWAP_EQD_PASSES] = '{60, 100, 150, 200};  // slip cycles after the swap frame start
  int swap_eqd_failed = 0;

  // MAP RECORDS
  function automatic string swap_eqd_records(int t);
    int slot = t % sink.RING;
    string text = "";
    if (sink.map_frame[slot] != t) return " (no map)";
    if (sink.map_aborted[slot]) text = " (aborted)";
    for (int k = 0; k < sink.map_neqd[slot]; k++)
      text = {text, $sformatf(" %0d:%0d", sink.eqd_onu[slot][k], sink.eqd_value[slot][k])};
    return (sink.map_neqd[slot] == 0) ? {text, " none"} : text;
  endfunction

  function automatic int swap_eqd_bursts(int t, int o);
    int slot = t % sink.RING;
    int n = 0;
    for (int b = 0; b < sink.map_nburst[slot]; b++) if (sink.burst_onu[slot][b] == o) n++;
    return n;
  endfunction

  // Map t must be delivered whole with exactly the records in want.
  function automatic void swap_eqd_expect(int t, string want, string where);
    string seen = swap_eqd_records(t);
    if (seen != want) fail($sformatf("%s map %0d carries the EqD records%s, expected%s", where, t, seen, want));
  endfunction

  // SLIP
  // The strobe schedule moves once the swap frame has started, so that the next strobe comes
  // delay cycles into it as word 0 of the next frame.
  task automatic swap_eqd_slip(int frame, int delay);
    longint s;
    wait_frame_cycle(frame, 10);
    s = frame_start(frame) + delay;
    slip_realign(s);
    while (cycle < s + 2) @(posedge clk);
    brx.clear();
    sink.last_frame = -1;
  endtask

  // ONU CONTEXT
  task automatic swap_eqd_context(int o, int state, int eqd, string where, output bit [127:0] entry);
    table_read(TBL_OCTX, o, entry);
    if (entry[26:24] != state || entry[21:0] != eqd)
      fail($sformatf("%s context of ONU %0d in state %0d with EqD %0d, expected state %0d EqD %0d", where, o,
                     entry[26:24], entry[21:0], state, eqd));
    onu_ctx_expect(o);
  endtask

  task automatic swap_eqd_pass(int pass);
    int delay = swap_eqd_delay[pass];
    int errors = err_count;
    int mismatches = sb.errors;
    int first_swap;
    int second_swap;
    int realigned;
    int after;
    int corrected = SWAP_EQD_PRESET + SWAP_EQD_DRIFTER - SWAP_EQD_LATE;
    string where = $sformatf("slip %0d cycles after the swap:", delay);
    string want;
    string queued = "";
    bit [127:0] entry;
    onu_t moved;

    start_up();
    for (int k = 0; k < sink.RING; k++) sink.map_frame[k] = -1;
    pop.reports_on = 1'b0;
    reg_write(REG_DRIFT_THRESH, 32'h0000_03E8);
    global_write(REG_CUTOFF, 1);
    global_write(REG_DEADLINE, 60000);
    global_write(REG_POLL, 0);

    // ONUS 0 TO 64 IN PRESET MODE
    // The drifter's correction is not its required EqD, so its records are checked here alone.
    for (int o = 0; o < SWAP_EQD_ONUS; o++) begin
      onu_delay(o, SWAP_EQD_PRESET + o);
      pop.drift_bits[o] = (o == SWAP_EQD_DRIFTER) ? 0 : o % 13 - 6;
      onu_write(o, '{SWAP_EQD_PRESET + o, MODE_PRESET, 0, o, 1});
      sla_set(o, 64 * 20, 0, 1000, 0, o);
    end
    pop.eqd_check[SWAP_EQD_DRIFTER] = 1'b0;
    pop.arrival_step(SWAP_EQD_DRIFTER, SWAP_EQD_LATE, word_index(15, 0));
    commit(1'b1, 0, -1, first_swap);
    if (first_swap != 8) abort_test($sformatf("%s first commit swapped in frame %0d, expected 8", where, first_swap));

    // NEW PRESET OF ONU 64
    moved = sh_onu[SWAP_EQD_MOVED];
    moved.preset = SWAP_EQD_MOVED_PRESET;
    onu_delay(SWAP_EQD_MOVED, SWAP_EQD_MOVED_PRESET);
    onu_write(SWAP_EQD_MOVED, moved);
    commit_start();
    second_swap = commit_sf;
    if (tb_frame != first_swap || second_swap != 16)
      abort_test($sformatf("%s second commit written in frame %0d for the swap of frame %0d, expected 8 and 16", where,
                           tb_frame, second_swap));

    // THRESHOLD LOWERED ONCE MAP 17 IS OPEN
    wait_frame_cycle(15, 1100);
    if (sink.frame < 17) fail($sformatf("%s map 17 not opened by frame 15 cycle 1100", where));
    reg_write(REG_DRIFT_THRESH, 32'h0000_0010);
    while (sink.last_frame < 17 && tb_frame == 15) @(posedge clk);
    for (int t = 10; t <= 17; t++) begin
      want = "";
      for (int o = 8 * (t - 10); o < 8 * (t - 9); o++) want = {want, $sformatf(" %0d:%0d", o, SWAP_EQD_PRESET + o)};
      swap_eqd_expect(t, want, where);
    end

    // CORRECTION OF THE DRIFTER
    // Its block of one sample closes at its burst of frame 15, and the context holds the mean
    // with a count of 0 until the frame of the map carrying the correction begins. The context
    // takes the new EqD a few cycles after the close, so it is read 200 cycles later.
    while (sb.model.corrections[SWAP_EQD_DRIFTER] == 0 && tb_frame == 15) @(posedge clk);
    wait_cycles(200);
    if (sb.model.corrections[SWAP_EQD_DRIFTER] != 1 || sb.model.n_corrections != 1)
      fail($sformatf("%s model made %0d corrections of ONU %0d and %0d in all by frame %0d cycle %0d, expected 1", where,
                     sb.model.corrections[SWAP_EQD_DRIFTER], SWAP_EQD_DRIFTER, sb.model.n_corrections, tb_frame,
                     tb_fcycle));
    swap_eqd_context(SWAP_EQD_DRIFTER, OST_SERVICE, corrected, where, entry);
    if (!entry[31] || entry[47:32] != SWAP_EQD_LATE || entry[63:56] != 0)
      fail($sformatf("%s context of ONU %0d holds %0d with sum %0d and count %0d, expected held with the mean %0d", where,
                     SWAP_EQD_DRIFTER, entry[31], $signed(entry[47:32]), entry[63:56], SWAP_EQD_LATE));
    swap_eqd_context(SWAP_EQD_MOVED, OST_EQD_PEND, SWAP_EQD_PRESET + SWAP_EQD_MOVED, where, entry);
    foreach (sb.model.eqd_queue[k])
      queued = {queued, $sformatf(" %0d:%0d", sb.model.eqd_queue[k].onu, sb.model.eqd_queue[k].eqd)};
    want = $sformatf(" %0d:%0d %0d:%0d", SWAP_EQD_MOVED, SWAP_EQD_PRESET + SWAP_EQD_MOVED, SWAP_EQD_DRIFTER, corrected);
    if (queued != want) fail($sformatf("%s model queue%s before the swap, expected%s", where, queued, want));

    // SWAP AND SLIP
    fork
      swap_eqd_slip(second_swap, delay);
    join_none
    commit_finish();
    realigned = second_swap + 1;
    if (tb_frame != realigned)
      fail($sformatf("%s frame %0d after the swap, expected %0d", where, tb_frame, realigned));

    // MAP OF THE REALIGNED CUTOFF
    after = realigned + 2;
    while (sink.last_frame < after && tb_frame < after) @(posedge clk);
    swap_eqd_expect(after, $sformatf(" %0d:%0d %0d:%0d", SWAP_EQD_MOVED, SWAP_EQD_MOVED_PRESET, SWAP_EQD_DRIFTER,
                                     corrected), where);
    if (swap_eqd_bursts(after, SWAP_EQD_MOVED) != 0)
      fail($sformatf("%s map %0d grants ONU %0d before its update is delivered", where, after, SWAP_EQD_MOVED));

    // LATER MAPS
    wait_frame_cycle(after + 1, 30000);
    for (int t = after + 1; t <= after + 3; t++) begin
      int slot = t % sink.RING;
      if (sink.map_frame[slot] != t || sink.map_aborted[slot]) begin
        fail($sformatf("%s map %0d missing or aborted", where, t));
        continue;
      end
      for (int k = 0; k < sink.map_neqd[slot]; k++)
        if (sink.eqd_onu[slot][k] == SWAP_EQD_MOVED || sink.eqd_onu[slot][k] == SWAP_EQD_DRIFTER)
          fail($sformatf("%s map %0d sends the EqD record %0d:%0d again", where, t, sink.eqd_onu[slot][k],
                         sink.eqd_value[slot][k]));
      if (swap_eqd_bursts(t, SWAP_EQD_MOVED) != 1 || swap_eqd_bursts(t, SWAP_EQD_DRIFTER) != 1)
        fail($sformatf("%s map %0d holds %0d bursts of ONU %0d and %0d of ONU %0d, expected one each", where, t,
                       swap_eqd_bursts(t, SWAP_EQD_MOVED), SWAP_EQD_MOVED, swap_eqd_bursts(t, SWAP_EQD_DRIFTER),
                       SWAP_EQD_DRIFTER));
    end

    // ARRIVALS ON THE NEW EQDS
    if (sb.model.last_err[SWAP_EQD_DRIFTER] != 0 || sb.model.last_err[SWAP_EQD_MOVED] != pop.drift_bits[SWAP_EQD_MOVED])
      fail($sformatf("%s ONUs %0d and %0d arrive %0d and %0d bits off, expected 0 and %0d", where, SWAP_EQD_DRIFTER,
                     SWAP_EQD_MOVED, sb.model.last_err[SWAP_EQD_DRIFTER], sb.model.last_err[SWAP_EQD_MOVED],
                     pop.drift_bits[SWAP_EQD_MOVED]));
    if (sb.model.n_corrections != 1) fail($sformatf("%s model made %0d corrections", where, sb.model.n_corrections));
    swap_eqd_context(SWAP_EQD_DRIFTER, OST_SERVICE, corrected, where, entry);
    swap_eqd_context(SWAP_EQD_MOVED, OST_SERVICE, SWAP_EQD_MOVED_PRESET, where, entry);

    // COUNTERS
    // Map 17 was delivered before the slip and frame 18 never reached its cutoff, so the slip
    // aborts no map, and frame 18 goes unchecked at DEADLINE because the slip ended frame 16.
    counter_expect(CNT_SLIP, 1, $sformatf("SLIP, %s", where));
    counter_expect(CNT_MAP_ABORT, 0, $sformatf("MAP_ABORT, %s", where));
    counter_expect(CNT_DEADLINE_MISS, 0, $sformatf("DEADLINE_MISS, %s", where));
    counter_expect(CNT_MISSING_STROBE, 0, $sformatf("MISSING_STROBE, %s", where));
    flag_expect(FL_DEADLINE, 1'b0, "DEADLINE");
    flag_expect(FL_ABORT, 1'b0, "ABORT");
    monitor_counters_expect();
    if (sb.errors != mismatches) fail($sformatf("%s %0d scoreboard mismatches", where, sb.errors - mismatches));
    if (err_count != errors) swap_eqd_failed++;

    $display("%5d  %5d  %-24s  %-24s  %9d  %11d", pass, delay, swap_eqd_records(after), swap_eqd_records(after + 1),
             sink.map_done_frame[after % sink.RING], sink.map_done_fcycle[after % sink.RING]);
  endtask

  // A slip early in a swap frame enters the next frame while the ranging unit may still be
  // reading the changed ONU entries into the EqD update queue. The map of the realigned cutoff
  // must carry the replaced PRESET in its queued place and the drift correction queued behind
  // it, and no later map may send either again.
  task automatic test_swap_realign_eqd();
    $display("Maps 19 and 20 follow the realign into frame 17. EqD records are ONU:EqD in map order, and map 19");
    $display("is delivered in the frame and frame cycle shown.");
    $display("%5s  %5s  %-24s  %-24s  %9s  %11s", "pass", "slip", "map 19", "map 20", "delivered", "frame cycle");
    for (int pass = 0; pass < SWAP_EQD_PASSES; pass++) swap_eqd_pass(pass);
    brx.print_summary();
    if (swap_eqd_failed != 0) fail($sformatf("%0d of %0d slip delays failed", swap_eqd_failed, SWAP_EQD_PASSES));
    note($sformatf("%0d maps seen, %0d records and %0d strobes checked by the scoreboard", sink.maps_seen,
                   sb.records_checked, sb.strobes_checked));
  endtask
