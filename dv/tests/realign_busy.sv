  // Slips whose realigned cutoff comes close to the end of the run before it. Under backlog
  // from 1,024 allocations and with CUTOFF 0 or 1, each realign is placed at its own offset
  // from the cycle in which the map of the frame's run is expected to end at the framer. The
  // frame entered by the realign and the next one must each get a whole map, which the
  // scoreboard compares record by record with the model.
  int busy_slips = 0;

  // Slip in frame g at the given offset from the map end seen one frame earlier, then the
  // maps of the two runs that follow it.
  task automatic realign_busy_at(int cutoff, int offset);
    int g = tb_frame;
    int mismatches = sb.errors;  // scoreboard errors before the slip
    int ended = sink.map_done_fcycle[(g + 1) % sink.RING];
    int slot = (g + 2) % sink.RING;
    longint s;
    string seen;

    if (sink.map_frame[(g + 1) % sink.RING] != g + 1 || sink.map_aborted[(g + 1) % sink.RING] ||
        sink.map_done_frame[(g + 1) % sink.RING] != g - 1) begin
      fail($sformatf("map %0d not delivered in frame %0d, no end to measure from", g + 1, g - 1));
      ended = 6000;
    end
    s = frame_start(g) + ended + offset;
    realign_at(s);
    busy_slips++;

    // The map of frame g + 2 may be closed with an abort mark as soon as the slip comes.
    sink.discarded_through = g + 2;
    wait_cycles(s + 2 - cycle);
    brx.clear();
    sink.last_frame = -1;

    // map of the frame's own run, cut by the slip or sent before it
    wait_frame_cycle(g + 3, 0);
    if (sink.map_frame[slot] != g + 2) seen = "no map";
    else if (sink.map_aborted[slot])
      seen = $sformatf("aborted %0d cycles after the strobe", sink.map_done_cycle[slot] - s);
    else if (sink.map_done_cycle[slot] < s)
      seen = $sformatf("ended %0d cycles before the strobe", s - sink.map_done_cycle[slot]);
    else seen = $sformatf("sent whole %0d cycles after the strobe", sink.map_done_cycle[slot] - s);

    // maps of the realigned cutoff and the run after it
    for (int t = g + 3; t <= g + 4; t++) begin
      int k = t % sink.RING;
      if (sink.map_frame[k] != t)
        fail($sformatf("CUTOFF %0d offset %0d: no map %0d after the slip", cutoff, offset, t));
      else if (sink.map_aborted[k])
        fail($sformatf("CUTOFF %0d offset %0d: map %0d aborted", cutoff, offset, t));
      else if (sink.map_ngrant[k] == 0)
        fail($sformatf("CUTOFF %0d offset %0d: map %0d has no grant under backlog", cutoff, offset, t));
    end
    if (sb.errors != mismatches)
      fail($sformatf("CUTOFF %0d offset %0d: %0d scoreboard mismatches", cutoff, offset,
                     sb.errors - mismatches));
    $display("%6d  %5d  %6d  %11d  %-42s  %6d  %6d", cutoff, g, offset, ended + offset, seen,
             sink.map_ngrant[(g + 3) % sink.RING], sink.map_ngrant[(g + 4) % sink.RING]);
  endtask

  task automatic test_realign_busy();
    localparam int ONUS = 128;
    int offsets_0[19] = '{-1000, -700, -500, -300, -150, -60, -20, -8, -3, -1, 0, 1, 2, 3, 5, 8, 16, 32,
                          64};
    int offsets_1[8] = '{-500, -150, -20, -3, 0, 2, 4, 16};
    int sf;
    int g;

    start_up();
    global_write(REG_CUTOFF, 0);
    silent_population(ONUS, 8, 0, 1'b1);
    counters_clear();
    reg_write(REG_FLAGS, (1 << FL_DEADLINE));

    // CUTOFF 0
    $display("cutoff  frame  offset  frame cycle  map of the frame's own run                  grants  next");
    wait_frame_mod3(0);
    foreach (offsets_0[i]) realign_busy_at(0, offsets_0[i]);

    // CUTOFF 1
    global_write(REG_CUTOFF, 1);
    commit(1'b1, 0, -1, sf);
    wait_frame(sf + 2);
    wait_frame_mod3(0);
    foreach (offsets_1[i]) realign_busy_at(1, offsets_1[i]);

    // third map after the last slip, then the counts
    g = tb_frame - 3;
    wait_frame_cycle(g + 4, 20000);
    if (sink.map_frame[(g + 5) % sink.RING] != g + 5 || sink.map_aborted[(g + 5) % sink.RING])
      fail($sformatf("map %0d not delivered after the last slip", g + 5));
    counter_expect(CNT_SLIP, busy_slips, "SLIP");
    counter_expect(CNT_DEADLINE_MISS, 0, "DEADLINE_MISS");
    flag_expect(FL_DEADLINE, 1'b0, "DEADLINE");
    note($sformatf("%0d slips, %0d maps seen, %0d records checked by the scoreboard", busy_slips,
                   sink.maps_seen, sb.records_checked));
  endtask
