  // A slip in mid-frame skips that frame's cutoff, so the cells of the frame it would have
  // planned stay unread. Sixteen frames on, one of them meets a notice for its row and the
  // other the read-out, and each counts as expired.
  task automatic test_notice_expired();
    int ready;
    int n;
    int id_read;
    int id_met;
    int id_new;
    bit [31:0] value;
    bit [31:0] slips;

    start_up();
    reg_write(REG_MISS_LIMIT, 0);
    notice_population(ready);
    wait_frame(ready + 2);
    // Silent ONUs keep the monitor out of the way, and with MISS_LIMIT 0 they stay in service.
    for (int o = 0; o < 5; o++) pop.silent[o] = 1'b1;
    pop.reports_on = 1'b0;
    wait_frame(tb_frame + 2);

    // notices for frame n + 2, whose cutoff in frame n the slip takes away
    wait_frame_mod3(0);
    n = tb_frame;
    id_read = notice_at(n, 5000, 1, n + 2, 100);
    id_met = notice_at(n, 5001, 3, n + 2, 100);
    notice_wait(id_met);
    wait_cycles(8);
    counter_read(CNT_SLIP, slips);
    realign_at(frame_start(n) + 30000);
    wait_frame(n + 1);
    brx.clear();
    sink.last_frame = -1;
    if (tb_fcycle >= cutoff_now()) fail($sformatf("realigned frame %0d already past its cutoff", tb_frame));
    counter_expect(CNT_SLIP, slips + 1, "SLIP");

    // a notice for frame n + 18 in the row of the unread cell of allocation 3
    id_new = notice_at(n + 1, 10000, 3, n + 18, 80);
    notice_wait(id_new);
    wait_frame(n + 3);
    expect_pinned(n + 3, 1, 0, "frame after the skipped one");
    notice_counter_expect(6, 1, "NTC_EXPIRED after the notice that met the unread cell");

    // the read-out of frame n + 18 finds the unread cell of allocation 1
    wait_frame(n + 19);
    expect_pinned(n + 18, 1, 0, "unread cell from before the slip");
    expect_pinned(n + 18, 3, 80, "notice that replaced the unread cell");
    notice_counter_expect(0, 3, "NTC_ACCEPTED");
    notice_counter_expect(6, 2, "NTC_EXPIRED");
    counter_expect(CNT_NOTICE_MISS, 2, "NOTICE_MISS");
    notice_counters_check();
    reg_read(REG_STATUS, value);
    if (!value[0]) fail("STATUS.LOCKED clear long after the slip");
  endtask
