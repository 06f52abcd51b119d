  // A swap frame holds its cutoff until frame cycle 2,048, so with CUTOFF 0 the deadline span
  // counts from there. DEADLINE 8,047 must be refused. At 8,048, with 1,024 backlogged
  // allocations and 512 grant records, the maps planned in two swap frames must still be
  // complete by the deadline.

  // Maps first to last against the deadline of the frame that planned each one. A map of a
  // swap frame must hold the given number of grant records, any number when it is negative.
  function automatic int swap_maps_expect(int first, int last, int swaps[2], int records = 512);
    int worst = 0;
    $display("map  done in frame  frame cycle  deadline  records  swap frame");
    for (int t = first; t <= last; t++) begin
      int s = t % sink.RING;
      int deadline = ep_deadline[epoch_of_run(t - 2)];
      bit swapped = (t - 2 == swaps[0]) || (t - 2 == swaps[1]);
      if (sink.map_frame[s] != t) begin
        fail($sformatf("map %0d not seen", t));
        continue;
      end
      $display("%4d  %13d  %11d  %8d  %7d  %s", t, sink.map_done_frame[s], sink.map_done_fcycle[s], deadline,
               sink.map_ngrant[s], swapped ? "yes" : "");
      if (sink.map_aborted[s] || sink.map_done_frame[s] != t - 2 || sink.map_done_fcycle[s] > deadline)
        fail($sformatf("map %0d complete in frame %0d cycle %0d (aborted %0d), deadline cycle %0d of frame %0d",
                       t, sink.map_done_frame[s], sink.map_done_fcycle[s], sink.map_aborted[s], deadline, t - 2));
      if (swapped) begin
        if (records >= 0 && sink.map_ngrant[s] != records)
          fail($sformatf("map %0d of swap frame %0d holds %0d grant records, not %0d", t, t - 2, sink.map_ngrant[s],
                         records));
        if (sink.map_done_fcycle[s] > worst) worst = sink.map_done_fcycle[s];
      end
    end
    return worst;
  endfunction

  task automatic test_swap_deadline();
    localparam int ONUS = 256;
    localparam int HOLD = 2048;
    localparam int SPAN = 6000;
    int sf;
    int swaps[2];
    int worst;
    sla_t s;

    start_up();
    for (int p = 0; p < 4; p++) profile_write(p, prof_make(8, 16, 8, 60, 8, 20));
    global_write(REG_POLL, {16'd8, 8'd255, 8'd8});
    pop.place_onus(sh_teq);
    onus_preset(0, ONUS, 4, 0);
    for (int a = 0; a < 1024; a++) begin
      sla_set(a, 0, 0, 100000, 1 + pop.rnd() % 255, a / 4);
      pop.saturate(a);
    end
    commit(1'b1, 0, -1, sf);
    wait_frame(service_frame(sf, ONUS) + 2);

    // one cycle short
    global_write(REG_CUTOFF, 0);
    global_write(REG_DEADLINE, HOLD + SPAN - 1);
    commit_model_refusal(RSN_TIMELINE, "CUTOFF 0, DEADLINE 8,047");
    // An admitted commit would leave the block and the model on different tables.
    if (err_count != 0) return;

    // smallest admitted DEADLINE, then a second swap with CUTOFF already 0
    global_write(REG_DEADLINE, HOLD + SPAN);
    commit(1'b1, 0, -1, swaps[0]);
    s = sh_sla[0];
    s.weight = (s.weight % 255) + 1;
    sla_write(0, s);
    commit(1'b1, 0, -1, swaps[1]);
    note($sformatf("DEADLINE %0d from swap frame %0d, second swap in frame %0d", HOLD + SPAN, swaps[0], swaps[1]));
    wait_frame_cycle(swaps[1] + 1, 20000);

    worst = swap_maps_expect(swaps[0] + 1, swaps[1] + 3, swaps);
    $display("latest map of a swap frame complete at frame cycle %0d, deadline %0d", worst, HOLD + SPAN);
    counter_expect(CNT_DEADLINE_MISS, 0, "DEADLINE_MISS");
    counter_expect(CNT_MAP_ABORT, 0, "MAP_ABORT");
    flag_expect(FL_DEADLINE, 1'b0, "DEADLINE");
  endtask
