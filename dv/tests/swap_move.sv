  // One commit under backlog moves allocation 3 from ONU 0 to ONU 1 and allocation 28 from
  // ONU 5 to ONU 4, and moves the block of ONU 3 from 16..19 to 18..22, while ONU 2 keeps its
  // block. No grant planned before a swap counts for a report after it. Reports of every tag
  // come in the frame before the swap and in each frame from it, and every estimate is read
  // back against the model after each report and again later in the frame.

  int swap_allocs[$];

  // Waits for a stretch with no swap, cutoff or run, so a report and its read-back see the
  // same estimate in the block and in the model.
  task automatic swap_quiet_time();
    forever begin
      int cutoff = cutoff_now();
      if (tb_fcycle < 3000) wait_frame_cycle(tb_frame, 3000);
      else if (tb_fcycle >= cutoff - 2000 && tb_fcycle < cutoff + 9000) wait_frame_cycle(tb_frame, cutoff + 9000);
      else if (tb_fcycle >= 65000) wait_frame_cycle(tb_frame + 1, 3000);
      else return;
    end
  endtask

  task automatic swap_est_expect(int a, string when);
    bit [31:0] word;
    int want;
    reg_write(REG_TBL_CMD, {1'b0, 12'h0, 3'(TBL_ACTX), 6'h0, 10'(a)});
    reg_read(REG_TBL_DATA0, word);
    want = sb.model.est[a];
    if (word[23:0] != want) fail($sformatf("%s: allocation %0d estimate %0d, model %0d", when, a, word[23:0], want));
  endtask

  // A report for every allocation, each naming its active ONU and one of the four tags.
  task automatic swap_reports(int round);
    foreach (swap_allocs[i]) begin
      int a = swap_allocs[i];
      int back = (round + a) % 4;
      int onu = sb.model.sla_active[a][103:96];
      swap_quiet_time();
      rpt.push(pop.report_beat(a, onu, tb_frame - back, 1500 + 61 * a + 400 * back));
      wait_cycles(300);
      swap_est_expect(a, $sformatf("report of frame %0d - %0d", tb_frame, back));
    end
  endtask

  task automatic swap_estimates(string when);
    foreach (swap_allocs[i]) begin
      swap_quiet_time();
      swap_est_expect(swap_allocs[i], when);
    end
  endtask

  task automatic swap_onu(int o, int first, int count);
    onu_write(o, '{pop.eqd_req[o], MODE_PRESET, 0, first, count});
  endtask

  task automatic swap_alloc(int a, int o, bit en);
    sla_set(a, 64 * 40, 64 * 200, 1500, 8, o);
    if (!en) begin
      sla_t s = sh_sla[a];
      s.en = 1'b0;
      sla_write(a, s);
    end
  endtask

  task automatic test_swap_move();
    int sf;
    int first[6] = '{0, 4, 8, 16, 24, 28};

    start_up();
    pop.reports_on = 1'b0;
    pop.place_onus(sh_teq);
    for (int o = 0; o < 6; o++) begin
      swap_onu(o, first[o], 4);
      for (int a = first[o]; a < first[o] + 4; a++) swap_alloc(a, o, 1'b1);
    end
    commit(1'b1, 0, -1, sf);
    wait_frame(service_frame(sf, 6));

    // backlog
    for (int o = 0; o < 6; o++)
      for (int a = first[o]; a < first[o] + 4; a++) rpt.push(pop.report_beat(a, o, tb_frame, 30000));
    wait_frame(tb_frame + 4);

    // moves and a new block for ONU 3
    swap_onu(0, 0, 3);
    swap_onu(1, 3, 5);
    swap_onu(3, 18, 5);
    swap_onu(4, 24, 5);
    swap_onu(5, 29, 3);
    swap_alloc(3, 1, 1'b1);
    swap_alloc(28, 4, 1'b1);
    swap_alloc(16, 3, 1'b0);
    swap_alloc(17, 3, 1'b0);
    for (int a = 20; a < 23; a++) swap_alloc(a, 3, 1'b1);
    for (int a = 0; a < 32; a++) if (sh_sla[a].en) swap_allocs.push_back(a);

    swap_reports(0);
    commit(1'b1, 0, -1, sf);
    note($sformatf("allocations 3 and 28 moved and ONU 3 on 18..22 from swap frame %0d", sf));

    for (int round = 1; round <= 5; round++) begin
      swap_reports(round);
      swap_estimates($sformatf("read again in frame %0d", tb_frame));
      wait_frame(sf + round);
    end
  endtask
