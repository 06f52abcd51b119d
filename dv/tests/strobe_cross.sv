  // Receiver reset and lock open leads longer than guard plus preamble, so the first burst
  // of every frame has strobes in the previous frame. Four profiles within the lead spread.
  task automatic test_strobe_cross();
    strobe_cross_run(32, 40);
  endtask

  // The body of strobe_cross for a number of ONUs and frames.
  task automatic strobe_cross_run(int onus, int frames);
    int sf;
    int start_frame;

    start_up();
    profile_write(0, prof_make(8, 16, 8, 200, 60, 100));
    profile_write(1, prof_make(8, 20, 12, 210, 70, 110));
    profile_write(2, prof_make(12, 24, 8, 220, 80, 120));
    profile_write(3, prof_make(16, 32, 16, 231, 91, 131));
    pop.place_onus(sh_teq);
    for (int o = 0; o < onus; o++) begin
      onu_t e;
      e.preset = pop.eqd_req[o];
      e.mode = MODE_PRESET;
      e.prof = o % 4;
      e.first = 2 * o;
      e.count = 2;
      onu_write(o, e);
      sla_set(2 * o, 64 * 10, 64 * 200, 60000, 8 + o, o);
      sla_set(2 * o + 1, 0, 64 * 50, 3000, 4 + (o % 7), o);
      if (o % 3 == 0) pop.saturate(2 * o);
      else pop.load[2 * o] = 64 * (500 + 97 * o);
      pop.load[2 * o + 1] = 64 * (20 + 13 * (o % 5));
    end
    commit(1'b1, 0, -1, sf);
    start_frame = service_frame(sf, onus);
    wait_frame(start_frame);
    brx.clear_results();
    wait_frame(start_frame + frames);

    brx.print_summary();
    for (int k = 0; k < 3; k++)
      if (brx.strobes_seen[k] == 0) fail($sformatf("no %s strobe in %0d frames", brx.kind_name[k], frames));
    if (brx.strobes_exact[0] != brx.strobes_seen[0] || brx.strobes_exact[1] != brx.strobes_seen[1]
        || brx.strobes_exact[2] != brx.strobes_seen[2])
      fail("strobes off their words");
    if (brx.crossed[SK_RESET] == 0) fail("no reset strobe fell in the previous frame");
    $display("strobes in a neighbouring frame: reset %0d, open %0d, close %0d", brx.crossed[0],
             brx.crossed[1], brx.crossed[2]);
  endtask
