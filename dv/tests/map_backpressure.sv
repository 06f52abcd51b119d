  // The framer stops taking map T after two records and holds TREADY low past the deadline
  // and past the abort point of T. T must close with the abort mark, and no strobe may fire
  // for it; the maps after it carry on.
  task automatic test_map_backpressure();
    int ready;
    int t;
    int s;
    bit [31:0] value;

    start_up();
    population(8, 2, 500, 16, 1'b1, ready);
    wait_frame(ready + 3);
    counters_clear();
    reg_write(REG_FLAGS, 32'hFFFF);

    t = tb_frame + 3;
    sink.hold_frame = t;
    sink.hold_after_beats = 2;
    sink.hold_release = word_cycle(word_index(t, -ep_abort_lead[epoch_of_map(t)])) + 200;
    note($sformatf("map %0d held after 2 records until cycle %0d", t, sink.hold_release));
    wait_frame(t + 2);

    s = t % sink.RING;
    if (sink.map_frame[s] != t) fail($sformatf("map %0d not seen", t));
    else begin
      if (!sink.map_aborted[s]) fail($sformatf("map %0d held past its abort point has no abort mark", t));
      note($sformatf("map %0d closed after %0d records at frame %0d cycle %0d", t, sink.map_records[s],
                     sink.map_done_frame[s], sink.map_done_fcycle[s]));
    end
    s = (t + 1) % sink.RING;
    if (sink.map_frame[s] != t + 1 || sink.map_aborted[s]) fail($sformatf("map %0d after the held one missing or aborted", t + 1));
    flags_read(value);
    if (!value[FL_DEADLINE]) fail("DEADLINE flag clear after a map missed its deadline");
    if (!value[FL_ABORT]) fail("ABORT flag clear after an aborted map");
    if (value[FL_SLIP] || value[FL_MISSING]) fail($sformatf("time base flags 0x%04h", value));
    counter_expect(CNT_DEADLINE_MISS, 1, "DEADLINE_MISS");
    counter_expect(CNT_MAP_ABORT, 1, "MAP_ABORT");
    wait_frame(tb_frame + 3);
    counter_expect(CNT_DEADLINE_MISS, 1, "DEADLINE_MISS three frames on");

    // random and long stalls that stay within the deadline
    sink.ready_percent = 70;
    sink.stall_per_million = 20;
    sink.stall_min = 50;
    sink.stall_max = 1500;
    wait_frame(tb_frame + 6);
    sink.ready_percent = 100;
    sink.stall_per_million = 0;
    wait_frame(tb_frame + 2);
    counter_expect(CNT_MAP_ABORT, 1, "MAP_ABORT after random backpressure");
    brx.print_summary();
  endtask
