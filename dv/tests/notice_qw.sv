  // A pinned burst that meets a quiet window. A discovery window requested before the cutoff
  // of frame n covers the end of frame n + 2, where slot 3 lies, so slot 3's grant is dropped
  // and counted while slot 2's grant in the same frame stays.
  task automatic test_notice_qw();
    localparam bit [11:0] REG_RANGE_CMD = 12'h0B0;
    localparam int EQD_MAX = 320000;
    localparam int WINDOW = (EQD_MAX + 31) / 32 + 128 + 8;  // no response time, no spread
    int ready;
    int n;
    int id;
    int w;

    start_up();
    global_write(REG_EQD_MAX, EQD_MAX);
    global_write(REG_QW_ALLOW, WINDOW + 1000);
    notice_population(ready);
    wait_frame(ready);

    n = tb_frame + 1;
    wait_frame_cycle(n, 2000);
    reg_write(REG_RANGE_CMD, 32'h1);
    void'(notice_at(n, 10000, 5, n + 2, 100));
    id = notice_at(n, 10001, 7, n + 2, 100);
    notice_wait(id);
    wait_frame(n + 2);

    // the window is the last WINDOW words of frame n + 2
    w = 100000 - WINDOW;
    expect_pinned(n + 2, 5, 100, "pinned grant clear of the quiet window");
    expect_pinned(n + 2, 7, 0, "pinned grant on the quiet window");
    begin
      int s = (n + 2) % sink.RING;
      if (sink.map_frame[s] != n + 2) fail($sformatf("map %0d not seen", n + 2));
      else
        for (int b = 0; b < sink.map_nburst[s]; b++)
          if (sink.burst_start[s][b] + sink.burst_len[s][b] > w)
            fail($sformatf("map %0d burst of ONU %0d at word %0d, length %0d, overlaps the quiet window from word %0d", n + 2,
                           sink.burst_onu[s][b], sink.burst_start[s][b], sink.burst_len[s][b], w));
    end
    notice_quiet();
    notice_counter_expect(8, 1, "NTC_QW_DROP");
    counter_expect(CNT_NOTICE_MISS, 1, "NOTICE_MISS");
    notice_counters_check();
  endtask
