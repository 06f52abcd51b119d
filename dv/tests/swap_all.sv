  // One commit under backlog changes every ONU with CUTOFF 0 and DEADLINE 8,048 in force. By
  // ONU number mod 4 it gives a new preset EqD, a new profile, a block one allocation shorter,
  // or a block that starts one allocation earlier with the allocation given up by its
  // neighbour and a new profile. The swap frame must take its cutoff at frame cycle 2,048,
  // so reports of an empty queue accepted before then stop the grants of map S + 2.

  bit all_watch = 1'b0;
  int all_ready_low[int];  // by frame, first frame cycle with s_ntc_tready low

  always @(posedge clk)
    if (all_watch && !s_ntc_tready && !all_ready_low.exists(tb_frame)) all_ready_low[tb_frame] = tb_fcycle;

  function automatic void all_enabled();
    swap_allocs.delete();
    for (int a = 0; a < 1024; a++) if (sh_sla[a].en) swap_allocs.push_back(a);
  endfunction

  // Allocations of the given list granted more than POLL_WORDS in map t.
  function automatic int all_granted(int t, int allocs[$]);
    int slot = t % sink.RING;
    int granted[int];
    if (sink.map_frame[slot] != t) begin
      fail($sformatf("map %0d not in the sink", t));
      return 0;
    end
    for (int g = 0; g < sink.map_ngrant[slot]; g++)
      if (sink.grant_alloc[slot][g] inside {allocs} && sink.grant_len[slot][g] > sh_poll[31:16])
        granted[sink.grant_alloc[slot][g]] = 1;
    return granted.num();
  endfunction

  // A report for every enabled allocation, all taken before an estimate is read.
  task automatic all_reports(int words);
    foreach (swap_allocs[i]) begin
      int a = swap_allocs[i];
      rpt.push(pop.report_beat(a, sh_sla[a].onu, tb_frame, words + 7 * a));
    end
    while (rpt.level != 0 || s_rpt_tvalid) @(posedge clk);
    wait_cycles(300);
  endtask

  task automatic test_swap_all();
    localparam int ONUS = 256;
    localparam int HOLD = 2048;
    localparam int SPAN = 6000;
    int sf;
    int swaps[2];
    int early[$];
    int granted[2];
    int worst;
    int sweeps = 0;

    start_up();
    all_watch = 1'b1;
    pop.reports_on = 1'b0;
    profile_write(1, prof_make(16, 32, 16, 120, 40, 60));
    global_write(REG_CUTOFF, 0);
    global_write(REG_DEADLINE, HOLD + SPAN);
    pop.place_onus(sh_teq);
    onus_preset(0, ONUS, 4, 0);
    for (int a = 0; a < 4 * ONUS; a++)
      sla_set(a, 0, (a % 4 == 0) ? 64 * 20 : 0, 100000, 1 + pop.rnd() % 255, a / 4);
    commit(1'b1, 0, -1, sf);
    wait_frame(service_frame(sf, ONUS));

    // backlog
    all_enabled();
    all_reports(30000);
    wait_frame(tb_frame + 3);

    // every ONU changes
    for (int o = 0; o < ONUS; o++) begin
      onu_t e = sh_onu[o];
      case (o % 4)
        0: begin
          e.preset = (pop.eqd_req[o] > 160000) ? pop.eqd_req[o] - 4000 : pop.eqd_req[o] + 4000;
          pop.eqd_req_next[o] = e.preset;
          pop.req_change[o] = 1'b1;
        end
        1: e.prof = 1;
        2: e.count = 3;
        3: begin
          e.first = 4 * o - 1;
          e.count = 5;
          e.prof = 2;
          begin
            sla_t s = sh_sla[4*o-1];
            s.onu = o;
            sla_write(4 * o - 1, s);
          end
        end
      endcase
      onu_write(o, e);
    end

    commit_start();
    sf = commit_sf;
    fork
      commit_finish();
      begin
        // reports for the swap frame's run, ahead of the held cutoff
        wait_frame_cycle(sf, HOLD - 350);
        for (int o = 1; o < ONUS; o += 4) begin
          early.push_back(4 * o);
          rpt.push(pop.report_beat(4 * o, o, sf, 0));
        end
        while (rpt.level != 0 || s_rpt_tvalid) @(posedge clk);
        note($sformatf("%0d reports on the port by frame cycle %0d of swap frame %0d", early.size(), tb_fcycle,
                       sf));
        if (tb_frame != sf || tb_fcycle >= HOLD - 100)
          fail("reports for the swap frame's run still queued near the hold");
      end
    join
    note($sformatf("every ONU changed from swap frame %0d, CUTOFF 0, DEADLINE %0d", sf, HOLD + SPAN));

    // estimates across the swap
    swap_allocs = early;
    swap_estimates($sformatf("report before the cutoff of swap frame %0d", sf));
    granted[0] = all_granted(sf + 1, early);
    granted[1] = all_granted(sf + 2, early);
    all_enabled();
    while (tb_frame < sf + 10) begin
      if (sweeps == 1) all_reports(25000);
      swap_estimates($sformatf("sweep %0d", sweeps));
      sweeps++;
    end
    note($sformatf("%0d sweeps of %0d estimates up to frame %0d", sweeps, swap_allocs.size(), tb_frame));

    // cutoff of the swap frame
    note($sformatf("of the %0d allocations with an empty report before the hold, %0d granted in map %0d and %0d in map %0d",
                   early.size(), granted[0], sf + 1, granted[1], sf + 2));
    if (granted[0] == 0)
      fail($sformatf("none of the allocations reported empty granted in map %0d, so map %0d cannot show the hold",
                     sf + 1, sf + 2));
    if (granted[1] != 0)
      fail($sformatf("%0d allocations reported empty before the hold still granted in map %0d", granted[1], sf + 2));
    if (NOTICE_EN != 0) begin
      if (!all_ready_low.exists(sf - 1) || !all_ready_low.exists(sf))
        fail("s_ntc_tready never low in the frame before the swap or in the swap frame");
      else begin
        note($sformatf("s_ntc_tready low from frame cycle %0d of frame %0d and %0d of swap frame %0d",
                       all_ready_low[sf-1], sf - 1, all_ready_low[sf], sf));
        if (all_ready_low[sf] != all_ready_low[sf-1] + HOLD)
          fail($sformatf("swap frame cutoff at frame cycle %0d, expected %0d", all_ready_low[sf],
                         all_ready_low[sf-1] + HOLD));
      end
    end

    // maps, aborts and EqD updates
    swaps = '{sf, sf};
    worst = swap_maps_expect(sf - 1, sf + 10, swaps, -1);
    $display("map of swap frame %0d complete at frame cycle %0d, deadline %0d", sf, worst, HOLD + SPAN);
    for (int o = 0; o < ONUS; o += 4)
      if (pop.eqd_update_frame[o] < sf + 2) fail($sformatf("no EqD update for ONU %0d from map %0d on", o, sf + 2));
    if (sb.maps_aborted != 0) fail($sformatf("%0d maps aborted", sb.maps_aborted));
    counter_expect(CNT_DEADLINE_MISS, 0, "DEADLINE_MISS");
    counter_expect(CNT_MAP_ABORT, 0, "MAP_ABORT");
    flag_expect(FL_DEADLINE, 1'b0, "DEADLINE");
    all_watch = 1'b0;
  endtask
