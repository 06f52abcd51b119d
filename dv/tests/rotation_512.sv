  // 1,024 backlogged allocations and room for 512 grant records: the rotation must reach
  // every allocation, and no map may carry more than 512 grants.
  task automatic test_rotation_512();
    localparam int WINDOW = 16;
    int sf;
    int first;
    int never = 0;
    int worst_gap = 0;
    bit [31:0] cuts;

    start_up();
    for (int p = 0; p < 4; p++) profile_write(p, prof_make(8, 16, 8, 60, 8, 20));
    global_write(REG_POLL, {16'd8, 8'd255, 8'd8});
    pop.place_onus(sh_teq);
    onus_preset(0, 256, 4, 0);
    for (int a = 0; a < 1024; a++) begin
      sla_set(a, 0, 0, 100000, 100, a / 4);
      pop.saturate(a);
    end
    commit(1'b1, 0, -1, sf);
    first = service_frame(sf, 256) + 8;
    stats_clear(first, first + WINDOW - 1);
    counters_clear();
    wait_frame(first + WINDOW - 2);

    for (int a = 0; a < 1024; a++) begin
      if (stats_grants[a] == 0) never++;
      if (max_grant_gap[a] > worst_gap) worst_gap = max_grant_gap[a];
    end
    counter_read(CNT_DBA_CUT, cuts);
    $display("most grant records in a map %0d, allocations never granted %0d, longest gap %0d frames, DBA_CUT %0d",
             stats_records_max, never, worst_gap, cuts);
    if (stats_records_max != 512) fail($sformatf("most grant records in a map %0d, expected 512", stats_records_max));
    if (never != 0) fail($sformatf("%0d allocations never granted in %0d frames", never, WINDOW));
    if (worst_gap > 4) fail($sformatf("an allocation waited %0d frames for a grant", worst_gap));
    if (cuts == 0) fail("DBA_CUT did not count with 1,024 backlogged allocations");
  endtask
