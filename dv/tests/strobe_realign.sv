  // Moves the strobe schedule so that the next strobe comes in cycle s as word 0 of frame
  // tb_frame + 1. The phase of that frame follows its number, so a slip is made only from a frame
  // number that leaves it in phase A or B.
  task automatic realign_at(longint s);
    if (tb_frame % 3 == 2) fail($sformatf("realign from frame %0d would start a phase C frame", tb_frame));
    tb_origin = s - (2 * longint'(FRAME_WORDS) * tb_frame) / 3;
    tb_origin_frame = 1;
    tb_next_start = s;
  endtask

  // Reports sampled in the cycle before, of and after the strobe, then the slip and its counts.
  task automatic realign_with_reports(longint s, bit [63:0] prior, bit [63:0] during, bit [63:0] next,
                                      int accepted, int dropped);
    longint unsigned model_accepted = sb.model.count.rpt_accepted;
    longint unsigned model_dropped = sb.model.count.rpt_drop[pk_ref_pkg::REF_DROP_TAG];
    bit [31:0] value;

    wait_cycles(s - 5000 - cycle);
    counters_clear();
    reg_write(REG_FLAGS, (1 << FL_SLIP) | (1 << FL_MISSING));
    rpt.directed_add(prior, s - 1);
    rpt.directed_add(during, s);
    rpt.directed_add(next, s + 1);
    realign_at(s);
    rpt.directed_wait();

    // No strobe fires for the frames planned before the slip, and the next map header may skip
    // the frames lost to it.
    brx.clear();
    sink.last_frame = -1;
    for (int i = 0; i < 3; i++)
      if (!rpt.dir_accepted[i]) fail($sformatf("directed report %0d at strobe cycle %0d not accepted", i - 1, s));

    reg_read(REG_STATUS, value);
    if (value[0]) fail("STATUS.LOCKED still set after a slip");
    // reports from the cutoff on wait for the run, which takes up to 6,000 cycles
    wait_cycles(8000);
    counter_expect(CNT_SLIP, 1, "SLIP");
    counter_expect(CNT_MISSING_STROBE, 0, "MISSING_STROBE");
    counter_expect(CNT_RPT_ACCEPTED, accepted, "RPT_ACCEPTED");
    counter_expect(CNT_RPT_DROP_TAG, dropped, "RPT_DROP_TAG");
    flag_expect(FL_SLIP, 1'b1, "SLIP");
    if (sb.model.count.rpt_accepted - model_accepted != accepted ||
        sb.model.count.rpt_drop[pk_ref_pkg::REF_DROP_TAG] - model_dropped != dropped)
      fail($sformatf("scoreboard took %0d reports and dropped %0d by tag, expected %0d and %0d",
                     sb.model.count.rpt_accepted - model_accepted,
                     sb.model.count.rpt_drop[pk_ref_pkg::REF_DROP_TAG] - model_dropped, accepted, dropped));
  endtask

  // Lock comes back with the second strobe in place after the one that started frame g.
  task automatic expect_relock(int g);
    bit [31:0] value;
    wait_frame_cycle(g + 1, 100);
    reg_read(REG_STATUS, value);
    if (value[0]) fail($sformatf("STATUS.LOCKED set after one strobe in place in frame %0d", g + 1));
    wait_frame_cycle(g + 2, 100);
    reg_read(REG_STATUS, value);
    if (!value[0]) fail($sformatf("STATUS.LOCKED clear after two strobes in place in frame %0d", g + 2));
  endtask

  // Silent ONUs keep the monitor out of the way, and with MISS_LIMIT 0 they stay in service.
  task automatic silent_population(int onus, int allocs, int assured_words, bit sat);
    int ready;
    reg_write(REG_MISS_LIMIT, 0);
    population(onus, allocs, assured_words, 16, sat, ready);
    wait_frame(ready + 2);
    for (int o = 0; o < onus; o++) pop.silent[o] = 1'b1;
    pop.reports_on = 1'b0;
    wait_frame(tb_frame + 2);
  endtask

  // Waits for the start of the next frame whose number is m modulo 3.
  task automatic wait_frame_mod3(int m);
    do wait_frame(tb_frame + 1); while (tb_frame % 3 != m);
  endtask

  // Slips whose strobe cycle holds a report, a cutoff or both, and a realign into a frame with
  // CUTOFF 0. Reports in the strobe cycle take the flywheel frame and those in the next cycle the
  // realigned one, so each carries a tag that only the intended frame accepts.
  task automatic test_strobe_realign();
    localparam int ONUS = 4;
    localparam int OCC = 64 * 40;
    int sf;
    int f;
    longint s;

    start_up();
    silent_population(ONUS, 2, 300, 1'b0);

    // SLIP IN MID-FRAME
    // Flywheel frame f accepts tag f - 3 in the strobe cycle, realigned frame f + 1 drops it
    // in the next cycle.
    wait_frame_mod3(0);
    f = tb_frame;
    s = frame_start(f) + 30000;
    realign_with_reports(s, pop.report_beat(0, 0, f, OCC), pop.report_beat(1, 0, f - 3, OCC),
                         pop.report_beat(2, 1, f - 3, OCC), 2, 1);
    if (tb_frame != f + 1) fail($sformatf("frame %0d after the slip, expected %0d", tb_frame, f + 1));
    expect_relock(f + 1);

    // SLIP ON THE CUTOFF
    // The flywheel reaches its cutoff in the strobe cycle, so frame f is planned and then
    // discarded. A report in that cycle has the flywheel tag f - 3 and waits for the run, and
    // the one after it has the realigned tag f + 1.
    wait_frame_mod3(1);
    f = tb_frame;
    s = frame_start(f) + cutoff_now();
    realign_with_reports(s, pop.report_beat(2, 1, f, OCC), pop.report_beat(3, 1, f - 3, OCC),
                         pop.report_beat(4, 2, f + 1, OCC), 3, 0);
    expect_relock(f + 1);

    // CUTOFF 0 AFTER A REALIGN
    // The realigned frame has no frame cycle 0, so its cutoff comes in frame cycle 1. The report
    // there has the realigned tag and is applied after the run.
    global_write(REG_CUTOFF, 0);
    commit(1'b1, 0, -1, sf);
    wait_frame(sf);
    wait_frame_mod3(0);
    f = tb_frame;
    s = frame_start(f) + 20000;
    realign_with_reports(s, pop.report_beat(5, 2, f, OCC), pop.report_beat(6, 3, f - 3, OCC),
                         pop.report_beat(7, 3, f + 1, OCC), 3, 0);
    expect_relock(f + 1);

    // maps after the last slip, and no deadline lost to a discarded frame
    wait_frame(tb_frame + 3);
    flag_expect(FL_DEADLINE, 1'b0, "DEADLINE");
    counter_expect(CNT_DEADLINE_MISS, 0, "DEADLINE_MISS");
    note($sformatf("%0d maps seen, %0d strobes checked by the scoreboard", sink.maps_seen, sb.strobes_checked));
  endtask
