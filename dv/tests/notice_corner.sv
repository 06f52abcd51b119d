  // Notices that meet other notices and commits: back-to-back notices to one cell, a commit
  // that moves, reassigns or disables slots and takes an ONU out of service between the
  // notices and their cutoff, and notices for the old and the new owner of one cell.
  task automatic test_notice_corner();
    localparam int MOVED = 0;
    int ready;
    int n;
    int sf;
    int cut;
    int id;
    onu_t moved;

    start_up();
    notice_population(ready);
    wait_frame(ready);

    // three notices to one cell in consecutive cycles, and demand that saturates
    n = tb_frame + 1;
    cut = ep_cutoff[epoch_of_run(n)];
    void'(notice_at(n, 1000, 3, n + 3, 10));
    void'(notice_at(n, 1001, 3, n + 3, 20));
    void'(notice_at(n, 1002, 3, n + 3, 30));
    void'(notice_at(n, 1003, 5, n + 3, 131000));
    void'(notice_at(n, 1004, 5, n + 3, 200));
    id = notice_at(n, 1005, 5, n + 3, 0);
    notice_wait(id);
    wait_frame(n + 2);
    expect_pinned(n + 3, 3, 60, "three notices in consecutive cycles");
    expect_pinned(n + 3, 5, NTC_SMALL_SIZE, "saturated demand");

    // notices before a commit that changes slots 1 to 3 and the EqD of ONU 0
    if (frame_start(next_superframe()) - cycle < 200000) wait_frame(next_superframe());
    sf = next_superframe();
    n = sf - 1;
    pin_write(1, 30000, NTC_SMALL_SIZE, 2);
    pin_write(2, 50000, NTC_SMALL_SIZE, 4);
    pin_write(3, pin_offset[3], NTC_SMALL_SIZE, 7, 1'b0);
    moved = sh_onu[MOVED];
    moved.preset = pop.eqd_req[MOVED] - 4000;
    pop.eqd_req_next[MOVED] = moved.preset;
    pop.req_change[MOVED] = 1'b1;
    pop.forget_backlog(2 * MOVED, 2);
    onu_write(MOVED, moved);
    wait_frame_cycle(sf - 2, 100);
    commit_start();
    if (commit_sf != sf) fail($sformatf("commit swaps in frame %0d, expected %0d", commit_sf, sf));
    void'(notice_at(n, 1000, 3, sf + 3, 40));
    void'(notice_at(n, 1001, 5, sf + 3, 40));
    void'(notice_at(n, 1002, 7, sf + 3, 40));
    void'(notice_at(n, 1003, 1, sf + 2, 40));
    void'(notice_at(n, 1004, 4, sf + 4, 40));
    id = notice_at(n, 1005, 1, sf + 12, 40);
    notice_wait(id);
    commit_finish();
    pins_swapped();

    // after the swap: the new owner of slot 1 meets the old owner's cell, slot 2's new owner
    void'(notice_at(sf, 2000, 2, sf + 3, 70));
    id = notice_at(sf, 2001, 4, sf + 4, 80);
    notice_wait(id);
    wait_frame(sf + 14);
    expect_pinned(sf + 2, 1, 0, "ONU out of service at the cutoff");
    expect_pinned(sf + 3, 3, 0, "old owner of a reassigned slot");
    expect_pinned(sf + 3, 2, 70, "new owner of slot 1 after the old owner's notice");
    expect_pinned(sf + 3, 5, 0, "old owner of slot 2");
    expect_pinned(sf + 3, 7, 0, "disabled slot");
    expect_pinned(sf + 4, 4, 80, "notice of slot 2's new owner after the swap");
    expect_pinned(sf + 12, 1, 40, "ONU back in service");

    // counters from the rules, then against the model
    notice_quiet();
    notice_counter_expect(0, 14, "NTC_ACCEPTED");
    notice_counter_expect(1, 0, "NTC_LATE");
    notice_counter_expect(2, 0, "NTC_HORIZON");
    notice_counter_expect(3, 1, "NTC_NO_SLOT");
    notice_counter_expect(4, 3, "NTC_REASSIGNED");
    notice_counter_expect(5, 1, "NTC_DISABLED");
    notice_counter_expect(6, 0, "NTC_EXPIRED");
    notice_counter_expect(7, 1, "NTC_TRUNCATED");
    counter_expect(CNT_NOTICE_MISS, 6, "NOTICE_MISS");
    notice_counters_check();
  endtask
