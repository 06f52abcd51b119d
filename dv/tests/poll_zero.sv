  // Allocations with a zero estimate are polled every POLL_PERIOD frames with POLL_WORDS, and
  // a poll lets an allocation with traffic report and be served.
  task automatic test_poll_zero();
    localparam int PERIOD = 6;
    localparam int WORDS = 24;
    localparam int WINDOW = 36;
    int sf;
    int first;

    start_up();
    global_write(REG_POLL, {16'(WORDS), 8'd16, 8'(PERIOD)});
    pop.place_onus(sh_teq);
    onus_preset(0, 4, 2, 0);
    for (int a = 0; a < 8; a++) sla_set(a, 0, 0, 5000, 16, a / 2);
    pop.load[5] = 64 * 100;
    commit(1'b1, 0, -1, sf);
    first = service_frame(sf, 4) + 2 * PERIOD;
    stats_clear(first, first + WINDOW - 1);
    wait_frame(first + WINDOW - 1);

    $display("alloc  grants  words  longest gap");
    for (int a = 0; a < 8; a++) begin
      $display("%5d  %6d  %5d  %11d", a, stats_grants[a], stats_alloc[a], max_grant_gap[a]);
      if (a == 5) continue;
      if (stats_grants[a] != WINDOW / PERIOD || stats_alloc[a] != WORDS * stats_grants[a] || max_grant_gap[a] != PERIOD)
        fail($sformatf("allocation %0d with zero estimate: %0d grants, %0d words, longest gap %0d; expected %0d polls of %0d words every %0d frames",
                       a, stats_grants[a], stats_alloc[a], max_grant_gap[a], WINDOW / PERIOD, WORDS, PERIOD));
    end
    if (stats_alloc[5] < 90 * WINDOW || stats_alloc[5] > 110 * WINDOW)
      fail($sformatf("allocation 5 with 100 words a frame granted %0d words in %0d frames", stats_alloc[5], WINDOW));
    brx.print_summary();
  endtask
