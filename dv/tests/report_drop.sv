  // One report of each drop cause, in the order the causes are checked, and valid ones.
  task automatic test_report_drop();
    int ready;
    int n;
    onu_t ranging;
    sla_t off;
    bit [63:0] beat;
    bit [31:0] value;
    int expected[16];

    start_up();
    pop.place_onus(sh_teq);
    onus_preset(0, 4, 2, 0);
    // ONU 4 waits for ranging and never answers, so it stays out of service
    ranging = '{0, MODE_RANGE, 0, 8, 2};
    onu_write(4, ranging);
    window_config(320000, 12, 12000, 0, 3);
    pop.range_answer[4] = 1'b0;
    for (int a = 0; a < 10; a++) if (a != 7) sla_set(a, 0, 64 * 100, 1000, 4, a / 2);
    off = '{0, 64 * 100, 1000, 4, 3, 1'b0};
    sla_write(7, off);
    begin
      int sf;
      commit(1'b1, 0, -1, sf);
      ready = service_frame(sf, 4);
    end
    wait_frame(ready + 8);

    pop.reports_on = 1'b0;
    wait_frame(tb_frame + 2);
    wait_frame_cycle(tb_frame + 1, 5000);
    counters_clear();
    reg_write(REG_FLAGS, 1 << FL_RPT_DROP);
    for (int i = 0; i < 16; i++) expected[i] = 0;
    n = tb_frame;

    // reserved bits, also together with later causes
    rpt.push(pop.report_beat(0, 0, n, 10) | 64'h1000_0000_0000_0000);
    rpt.push(pop.report_beat(0, 0, n, 10) | 64'h0000_0000_0800_0000);
    rpt.push(pop.report_beat(0, 0, n, 10) | 64'h0000_0000_0000_1000);
    rpt.push(pop.report_beat(2000, 0, n, 10) | 64'h0100_0000_0000_0000);
    expected[CNT_RPT_DROP_RSVD] = 4;
    // allocation out of range, also with a disabled-entry index pattern
    rpt.push(pop.report_beat(1024, 0, n, 10));
    rpt.push(pop.report_beat(4095, 0, n, 10));
    expected[CNT_RPT_DROP_RANGE] = 2;
    // disabled SLA entry, before the ONU check
    rpt.push(pop.report_beat(7, 3, n, 10));
    rpt.push(pop.report_beat(500, 9, n, 10));
    expected[CNT_RPT_DROP_DISABLED] = 2;
    // ONU field differs, before the service check
    rpt.push(pop.report_beat(0, 1, n, 10));
    rpt.push(pop.report_beat(8, 5, n, 10));
    expected[CNT_RPT_DROP_ONU] = 2;
    // ONU not in service
    rpt.push(pop.report_beat(8, 4, n, 10));
    rpt.push(pop.report_beat(9, 4, n, 10));
    expected[CNT_RPT_DROP_INACTIVE] = 2;
    // frame tag ahead of the frame
    rpt.push(pop.report_beat(0, 0, n + 2, 10));
    rpt.push(pop.report_beat(1, 0, n + 3, 10));
    rpt.push(pop.report_beat(2, 1, n + 4, 10));
    expected[CNT_RPT_DROP_TAG] = 3;
    // valid, tags N down to N-3 would all pass; N-1 also holds if applied a frame later
    rpt.push(pop.report_beat(0, 0, n, 0));
    rpt.push(pop.report_beat(1, 0, n - 1, 0));
    rpt.push(pop.report_beat(3, 1, n - 1, 0));
    expected[CNT_RPT_ACCEPTED] = 3;

    wait_cycles(3000);
    counter_expect(CNT_RPT_ACCEPTED, expected[CNT_RPT_ACCEPTED], "RPT_ACCEPTED");
    counter_expect(CNT_RPT_DROP_RSVD, expected[CNT_RPT_DROP_RSVD], "RPT_DROP_RSVD");
    counter_expect(CNT_RPT_DROP_RANGE, expected[CNT_RPT_DROP_RANGE], "RPT_DROP_RANGE");
    counter_expect(CNT_RPT_DROP_DISABLED, expected[CNT_RPT_DROP_DISABLED], "RPT_DROP_DISABLED");
    counter_expect(CNT_RPT_DROP_ONU, expected[CNT_RPT_DROP_ONU], "RPT_DROP_ONU");
    counter_expect(CNT_RPT_DROP_INACTIVE, expected[CNT_RPT_DROP_INACTIVE], "RPT_DROP_INACTIVE");
    counter_expect(CNT_RPT_DROP_TAG, expected[CNT_RPT_DROP_TAG], "RPT_DROP_TAG");
    flags_read(value);
    if (!value[FL_RPT_DROP]) fail("RPT_DROP flag clear after dropped reports");

    // the flag stays clear with valid reports only
    reg_write(REG_FLAGS, 1 << FL_RPT_DROP);
    rpt.push(pop.report_beat(0, 0, tb_frame, 0));
    wait_cycles(2000);
    flags_read(value);
    if (value[FL_RPT_DROP]) fail("RPT_DROP flag set by a valid report");
  endtask
