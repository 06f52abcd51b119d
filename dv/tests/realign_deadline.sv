  // A realign early in a backlogged run, with DEADLINE at the smallest span from CUTOFF that
  // the commit check admits. The cutoff of the realigned frame waits for the run before it,
  // so its map can miss DEADLINE, and with the abort point close behind DEADLINE it can be
  // aborted. The counters must match what the framer saw.
  int late_offsets_1[5] = '{40, 300, 600, 1400, 2500};
  int late_offsets_2[8] = '{40, 150, 300, 350, 450, 600, 800, 1700};
  int late_outcomes[3];  // on time, late, aborted

  task automatic late_at(int x);
    int g;
    int cut;
    int deadline;
    int mismatches = sb.errors;
    longint s;
    int late_min = 0;
    int late_max = 0;
    int aborts = 0;
    int discards;
    bit started;
    bit [31:0] missed;
    bit [31:0] aborted;
    bit [31:0] value;
    string outcome = "";

    // counters and flags before the slip, once the map planned in frame g - 1 is out
    wait_frame_mod3(2);
    g = tb_frame + 1;
    cut = cutoff_now();
    deadline = ep_deadline[epoch_of_run(g)];
    wait_frame_cycle(g - 1, 20000);
    cut_notices(g + 2, g + 5);
    counter_read(CNT_DEADLINE_MISS, missed);
    counter_read(CNT_MAP_ABORT, aborted);
    reg_write(REG_FLAGS, (1 << FL_DEADLINE) | (1 << FL_ABORT));

    // slip x cycles after the cutoff of frame g
    wait_frame(g);
    s = frame_start(g) + cut + x;
    sink.discarded_through = g + 2;
    cut_slip(s, g + 2, started);

    // the map of the kept cutoff and the one after it
    wait_frame_cycle(g + 2, 20000);
    cut_unsent_expect(g + 2, started);
    discards = sink.map_frame[(g + 2) % sink.RING] == g + 2 && sink.map_aborted[(g + 2) % sink.RING];
    for (int t = g + 3; t <= g + 4; t++) begin
      int k = t % sink.RING;
      string seen;
      if (sink.map_frame[k] != t) begin
        fail($sformatf("offset %0d: no map %0d after the slip", x, t));
        continue;
      end
      if (sink.map_aborted[k]) begin
        aborts++;
        late_min++;
        late_max++;
        seen = $sformatf("aborted at %0d", sink.map_done_fcycle[k]);
      end else begin
        if (sink.map_done_frame[k] != t - 2 || sink.map_done_fcycle[k] > deadline) late_min++;
        if (sink.map_done_frame[k] != t - 2 || sink.map_done_fcycle[k] >= deadline) late_max++;
        seen = $sformatf("%s at %0d", (sink.map_done_frame[k] == t - 2 && sink.map_done_fcycle[k] <= deadline) ?
                         "on time" : "late", sink.map_done_fcycle[k]);
        if (sink.map_ngrant[k] == sink.map_npinned[k])
          fail($sformatf("offset %0d: map %0d has no DBA grant under backlog", x, t));
        cut_pinned_expect(t, $sformatf("offset %0d map %0d", x, t));
      end
      if (t == g + 3) begin
        outcome = seen;
        late_outcomes[sink.map_aborted[k] ? 2 : (late_min != 0) ? 1 : 0]++;
      end
    end

    // counts against the framer's view
    counter_read(CNT_DEADLINE_MISS, value);
    missed = value - missed;
    counter_read(CNT_MAP_ABORT, value);
    aborted = value - aborted;
    if (missed < late_min || missed > late_max)
      fail($sformatf("offset %0d: DEADLINE_MISS counted %0d, the framer saw %0d late maps", x, missed, late_min));
    if (aborted != aborts + discards)
      fail($sformatf("offset %0d: MAP_ABORT counted %0d, the framer saw %0d aborted maps and %0d discarded", x,
                     aborted, aborts, discards));
    flag_expect(FL_DEADLINE, missed != 0, "DEADLINE");
    flag_expect(FL_ABORT, aborted != 0, "ABORT");
    if (sb.errors != mismatches) fail($sformatf("offset %0d: %0d scoreboard mismatches", x, sb.errors - mismatches));
    $display("%6d  %8d  %5d  %6d  %-26s  %-20s  %13d  %9d", cut, deadline, g, x, cut_map(g + 2, s), outcome,
             missed, aborted);
  endtask

  task automatic test_realign_deadline();
    int sf;

    // CUTOFF 1 with the smallest DEADLINE, measured from 2,048
    cut_start(1, 8048);
    $display("The map of the cut run ends the given number of cycles after the strobe, the kept one's in its frame cycle.");
    $display("cutoff  deadline  frame  offset  map of the cut run          map of the kept one   DEADLINE_MISS  MAP_ABORT");
    foreach (late_offsets_1[i]) late_at(late_offsets_1[i]);

    // A span of 6,000 from CUTOFF 2,048, and the abort point 300 cycles after DEADLINE. Word
    // 12,525 of a frame is the abort point of the map that it plans.
    global_write(REG_CUTOFF, 2048);
    global_write(REG_T_EQ, 131071);
    global_write(REG_TX_LATENCY, 200000 - 12525 - 131071);
    commit(1'b1, 0, -1, sf);
    wait_frame(sf + 1);
    foreach (late_offsets_2[i]) late_at(late_offsets_2[i]);

    counter_expect(CNT_SLIP, cut_slips, "SLIP");
    notice_counter_expect(6, 0, "NTC_EXPIRED");
    notice_counters_check();
    note($sformatf("maps of kept cutoffs: %0d on time, %0d late, %0d aborted", late_outcomes[0], late_outcomes[1],
                   late_outcomes[2]));
    if (late_outcomes[1] + late_outcomes[2] == 0) fail("no map of a kept cutoff missed DEADLINE, so the case was not made");
  endtask
