  // Commits in mid-traffic. The first changes profile 0 and the preset EqD of one ONU, with
  // shadow writes while it is pending. Then tables the check must refuse, which leave the
  // active bank and the traffic alone.
  task automatic test_commit_traffic();
    localparam int ONUS = 16;
    localparam int MOVED = 3;
    int ready;
    int sf;
    int update;
    int resumed = -1;
    bit [31:0] value;
    bit [127:0] entry;
    sla_t changed;
    onu_t moved;
    onu_t wide;

    start_up();
    profile_write(1, prof_make(16, 32, 16, 120, 40, 60));
    pop.place_onus(sh_teq);
    for (int o = 0; o < ONUS; o++) begin
      onu_t e = '{pop.eqd_req[o], MODE_PRESET, o % 2, 2 * o, 2};
      onu_write(o, e);
    end
    for (int a = 0; a < 2 * ONUS; a++) begin
      sla_set(a, 64 * 20, 64 * 300, 100000, 10 + a, a / 2);
      if (a % 2 == 0) pop.saturate(a);
      else pop.load[a] = 64 * 200;
    end
    commit(1'b1, 0, -1, sf);
    ready = service_frame(sf, ONUS);
    wait_frame(ready + 4);

    // profile and EqD change, shadow writes while pending
    profile_write(0, prof_make(32, 64, 32, 90, 12, 50));
    moved = sh_onu[MOVED];
    moved.preset = pop.eqd_req[MOVED] - 4000;
    pop.eqd_req_next[MOVED] = moved.preset;
    pop.req_change[MOVED] = 1'b1;
    pop.forget_backlog(2 * MOVED, 2);
    onu_write(MOVED, moved);
    commit_start();
    reg_write(REG_STALE, 99, RESP_SLVERR);
    reg_write(REG_PROF_BASE + 16, 32'h0, RESP_SLVERR);
    changed = sh_sla[0];
    changed.weight = 200;
    table_write(TBL_SLA, 0, sla_pack(changed), 4, RESP_SLVERR);
    reg_write(REG_CTRL, 32'h1);
    flags_read(value);
    if (!value[FL_SHADOW_WR]) fail("SHADOW_WR clear after shadow writes during a pending commit");
    commit_finish();
    sf = commit_sf;
    watch_clear(2 * MOVED, 2 * MOVED + 1);
    reg_expect(REG_STALE, 64, 32'hFFFF_FFFF, "STALE_FRAMES after a refused shadow write");
    reg_expect(REG_PROF_BASE + 16, prof_word_a(sh_prof[2]), 32'hFFFF_FFFF, "PROF2_A after a refused shadow write");
    table_read(TBL_SLA, 0, entry);
    if (entry != sla_pack(sh_sla[0])) fail($sformatf("SLA shadow entry 0 changed by a write during the commit: 0x%032h", entry));

    // the moved ONU waits for the map with its update
    while (pop.eqd_update_frame[MOVED] < sf && tb_frame < sf + 8) wait_frame(tb_frame + 1);
    update = pop.eqd_update_frame[MOVED];
    if (update < sf) fail($sformatf("no EqD update for ONU %0d by frame %0d", MOVED, tb_frame));
    else begin
      wait_frame(update + 2);
      for (int t = sf + 2; t <= update; t++)
        if (watch_get(0, t) > 0 || watch_get(1, t) > 0)
          fail($sformatf("ONU %0d granted in map %0d, before its EqD update in map %0d was delivered", MOVED, t, update));
      for (int t = update + 1; t <= update + 4 && resumed < 0; t++)
        if (watch_get(0, t) > 0) resumed = t;
      note($sformatf("ONU %0d: EqD update in map %0d, granted again from map %0d", MOVED, update, resumed));
      if (resumed < 0) fail($sformatf("ONU %0d not granted within four maps after its EqD update", MOVED));
    end

    // allocation range
    wide = '{pop.eqd_req[20], MODE_PRESET, 0, 1020, 8};
    onu_write(20, wide);
    commit_start();
    commit_finish(1'b0, RSN_ALLOC_RANGE, 20);
    onu_write(20, '{0, MODE_OFF, 0, 0, 0});
    table_read(TBL_ONU_ACT, 20, entry);
    if (entry != 0) fail($sformatf("ONU active entry 20 after a refused commit 0x%016h", entry[63:0]));

    // admission with a pinned slot and a quiet-window allowance
    reg_write(REG_PIN_BASE, (1 << 31) | 90000);
    reg_write(REG_PIN_BASE + 4, (0 << 20) | 2000);
    global_write(REG_QW_ALLOW, 85000);
    commit_start();
    commit_finish(1'b0, RSN_ADMISSION);
    reg_write(REG_PIN_BASE, 0);
    reg_write(REG_PIN_BASE + 4, 0);
    global_write(REG_QW_ALLOW, 0);
    table_read(TBL_SLA_ACT, 0, entry);
    if (entry != sla_pack(sh_sla[0])) fail($sformatf("SLA active entry 0 after refused commits 0x%032h", entry));

    wait_frame(tb_frame + 4);
    counter_expect(CNT_MAP_ABORT, 0, "MAP_ABORT");
    brx.print_summary();
  endtask
