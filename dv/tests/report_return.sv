  // An ONU out of service for 9, 17 and 100 frames comes back, and reports of each tag
  // accepted before its first run set the estimate without the grants planned before it left.

  // Newest frame of the allocation's history in the model.
  function automatic int unsigned rr_last_planned(int a);
    int unsigned last = 0;
    for (int e = 0; e < 3; e++)
      if (sb.model.hist_frame[a][e] > last) last = sb.model.hist_frame[a][e];
    return last;
  endfunction

  // The allocation is disabled with its ONU and enabled again on its return, because the
  // commit check refuses an enabled allocation on an ONU in MODE 0 (ALLOC_ONU).
  task automatic rr_onu_mode(int o, int mode, output int swap_frame);
    onu_t e;
    sla_t s = sh_sla[o];
    longint unsigned refused = sb.model.count.refused;
    bit [31:0] value;

    e.preset = pop.eqd_req[o];
    e.mode = mode;
    e.prof = 0;
    e.first = o;
    e.count = 1;
    onu_write(o, e);
    s.en = mode != MODE_OFF;
    sla_write(o, s);
    commit(1'b1, 0, -1, swap_frame);

    flags_read(value);
    if (value[FL_REFUSED] || !value[FL_SWAPPED])
      fail($sformatf("commit of ONU %0d MODE %0d not swapped at frame %0d (REFUSED %0d SWAPPED %0d)", o, mode,
                     swap_frame, value[FL_REFUSED], value[FL_SWAPPED]));
    if (sb.model.count.refused != refused) fail($sformatf("model refused the commit of ONU %0d MODE %0d", o, mode));
    if (sb.model.onu_active[o][33:32] != mode || sb.model.sla_active[o][127] != s.en)
      fail($sformatf("model active bank holds ONU %0d MODE %0d allocation EN %0d after the swap", o,
                     sb.model.onu_active[o][33:32], sb.model.sla_active[o][127]));
    note($sformatf("ONU %0d MODE %0d with allocation EN %0d swapped in at frame %0d", o, mode, s.en, swap_frame));
  endtask

  task automatic rr_ctx_expect(int a, string when);
    bit [127:0] entry;
    bit [127:0] want = sb.model.ref_alloc_ctx(a);
    table_read(TBL_ACTX, a, entry);
    if (entry[115:0] != want[115:0])
      fail($sformatf("%s: allocation %0d context estimate %0d history 0x%015h, model estimate %0d history 0x%015h",
                     when, a, entry[23:0], entry[115:56], want[23:0], want[115:56]));
    else note($sformatf("%s: allocation %0d estimate %0d as in the model", when, a, entry[23:0]));
  endtask

  // A backlog far above what the frames out of service could drain, so every entry of the
  // history holds a grant when the ONU leaves.
  task automatic rr_fill(int o);
    rpt.push(pop.report_beat(o, o, tb_frame, 200000));
    wait_frame(tb_frame + 4);
    for (int e = 0; e < 3; e++)
      if (sb.model.hist_grant[o][e] == 0) fail($sformatf("allocation %0d has a history entry of 0 words", o));
  endtask

  // Back in service: one report of each tag before the first run that visits the ONU.
  task automatic rr_return(int o, int unsigned last, int frames);
    int unsigned first = 0;
    wait_onu_state(o, OST_SERVICE, 12, "in service again");
    wait_cycles(200);
    for (int j = 0; j < 4; j++) begin
      rpt.push(pop.report_beat(o, o, tb_frame - j, 20000 + 1000 * j));
      wait_cycles(400);
      rr_ctx_expect(o, $sformatf("report of tag %0d after %0d frames out", (tb_frame - j) % 8, frames));
    end
    if (rr_last_planned(o) != last) fail($sformatf("ONU %0d planned again before its reports were applied", o));

    wait_frame(tb_frame + 3);
    for (int e = 0; e < 3; e++)
      if (sb.model.hist_frame[o][e] > last && (first == 0 || sb.model.hist_frame[o][e] < first))
        first = sb.model.hist_frame[o][e];
    note($sformatf("ONU %0d planned in frame %0d, then again from frame %0d", o, last, first));
    if (first - last - 1 != frames)
      fail($sformatf("ONU %0d was out of service for %0d frames, expected %0d", o, first - last - 1, frames));
    rr_ctx_expect(o, "after the first runs");
  endtask

  task automatic test_report_return();
    int ready;
    int sf;
    int unsigned last;
    int x;

    start_up();
    pop.place_onus(sh_teq);
    onus_preset(0, 2, 1, 0);
    sla_set(0, 0, 64 * 200, 3000, 8, 0);
    sla_set(1, 0, 64 * 200, 3000, 8, 1);
    commit(1'b1, 0, -1, sf);
    ready = service_frame(sf, 2);
    pop.reports_on = 1'b0;
    wait_frame(ready + 2);
    rpt.push(pop.report_beat(1, 1, tb_frame, 200000));

    // OUT THROUGH MODE FOR 9 AND 17 FRAMES
    // Off from swap frame s, the last run to visit the ONU plans s + 1 and the first after
    // its return to preset mode at swap frame r plans r + 3.
    for (int k = 1; k <= 2; k++) begin
      int r;
      rr_fill(0);
      rr_onu_mode(0, MODE_OFF, sf);
      wait_frame(sf + 3);
      last = rr_last_planned(0);
      if (last != sf + 1) fail($sformatf("ONU %0d last planned in frame %0d, expected %0d", 0, last, sf + 1));
      if (sb.model.onu_state[0] == OST_SERVICE) fail("ONU 0 still in service in MODE 0");
      onu_ctx_expect(0);
      if (k == 2) wait_frame(sf + 8);
      rr_onu_mode(0, MODE_PRESET, r);
      rr_return(0, last, 8 * k + 1);
    end

    // OUT THROUGH THE MONITOR FOR 100 FRAMES
    // The ONU goes silent from the map delivered in frame x, which is the map of x + 2. It is
    // suspended on that missing burst before the cutoff of x + 2, so x + 3 is its last planned
    // frame and a return swap at x + 101 gives 100 frames. MODE 0 and then MODE 2 bring it back.
    rr_fill(0);
    reg_write(REG_MISS_LIMIT, 1);
    x = next_superframe() + 3;
    wait_frame(x);
    pop.silent[0] = 1'b1;
    wait_onu_state(0, OST_SUSPENDED, 3, "suspended");
    wait_frame(tb_frame + 3);
    pop.silent[0] = 1'b0;
    reg_write(REG_MISS_LIMIT, 0);
    last = rr_last_planned(0);
    if ((last + 98) % 8 != 0) fail($sformatf("ONU %0d last planned in frame %0d, no swap frame gives 100 frames", 0, last));
    rr_onu_mode(0, MODE_OFF, sf);
    onu_ctx_expect(0);
    wait_frame(last + 98 - 7);
    rr_onu_mode(0, MODE_PRESET, sf);
    if (sf != last + 98) fail($sformatf("return swap in frame %0d, expected %0d", sf, last + 98));
    rr_return(0, last, 100);
    monitor_counters_expect();
  endtask
