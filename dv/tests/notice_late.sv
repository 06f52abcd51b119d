  // Notices around the cutoff and the ends of the horizon: the last cycle before the cutoff,
  // the cutoff cycle itself (held through the read-out, then late), a frame already cut, the
  // horizon's last frame and the one past it, notices without a slot and a truncated demand.
  task automatic test_notice_late();
    int ready;
    int n;
    int cut;
    int id_before;
    int id_at;
    int id_gone;
    int id_open;
    int id_last;
    int id_past;
    int id_trunc;
    int id_long;
    bit [63:0] reserved;

    start_up();
    notice_population(ready);
    wait_frame(ready);
    n = tb_frame + 1;
    cut = ep_cutoff[epoch_of_run(n)];

    // around the cutoff of frame n
    id_before = notice_at(n, cut - 1, 1, n + 2, 100);
    id_at = notice_at(n, cut, 3, n + 2, 100);
    id_gone = notice_at(n, cut + 40, 5, n + 1, 100);
    id_open = notice_at(n, cut + 41, 5, n + 3, 120);
    id_last = notice_at(n, cut + 42, 7, n + 18, 50);
    id_past = notice_at(n, cut + 43, 7, n + 19, 50);
    id_trunc = notice_at(n, cut + 44, 0, n + 4, 800);
    id_long = notice_at(n, cut + 45, 1, n - 100, 10);
    void'(notice_at(n, cut + 46, 8, n + 5, 10));
    void'(notice_at(n, cut + 47, 1500, n + 5, 10));
    reserved = notice_beat(1, n + 5, 10);
    reserved[50] = 1'b1;
    void'(ntc.push(reserved, frame_cycle_abs(n, cut + 48)));
    notice_wait(id_long);
    wait_cycles(8);

    if (ntc.accept_cycle[id_before] != frame_cycle_abs(n, cut - 1))
      fail($sformatf("notice offered in cycle CUTOFF - 1 accepted %0d cycles later", ntc.accept_cycle[id_before] - frame_cycle_abs(n, cut - 1)));
    if (ntc.accept_cycle[id_at] != frame_cycle_abs(n, cut + 32))
      fail($sformatf("notice offered in the cutoff cycle accepted in frame cycle %0d, expected %0d", ntc.accept_fcycle[id_at], cut + 32));

    wait_frame(n + 5);
    expect_pinned(n + 2, 1, 100, "notice in cycle CUTOFF - 1");
    expect_pinned(n + 2, 3, 0, "notice offered in the cutoff cycle");
    expect_pinned(n + 1, 5, 0, "notice for a frame already cut");
    expect_pinned(n + 3, 5, 120, "notice for the first open frame after the cutoff");
    expect_pinned(n + 4, 0, 300, "demand above SIZE");
    wait_frame(n + 19);
    expect_pinned(n + 18, 7, 50, "notice for the horizon's last frame");
    expect_pinned(n + 19, 7, 0, "notice past the horizon");

    // counters from the rules, then against the model
    notice_quiet();
    notice_counter_expect(0, 11, "NTC_ACCEPTED");
    notice_counter_expect(1, 3, "NTC_LATE");
    notice_counter_expect(2, 1, "NTC_HORIZON");
    notice_counter_expect(3, 3, "NTC_NO_SLOT");
    notice_counter_expect(4, 0, "NTC_REASSIGNED");
    notice_counter_expect(5, 0, "NTC_DISABLED");
    notice_counter_expect(6, 0, "NTC_EXPIRED");
    notice_counter_expect(7, 1, "NTC_TRUNCATED");
    counter_expect(CNT_NOTICE_MISS, 8, "NOTICE_MISS");
    notice_counters_check();
  endtask
