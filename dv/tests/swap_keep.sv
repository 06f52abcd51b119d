  // One commit under backlog moves allocation 3 from ONU 0 to ONU 1, moves the block of ONU 3
  // from 12..15 to 13..15 and leaves ONUs 2, 4 and 5 alone. The swap keeps the history of the
  // allocations of ONUs 2, 4 and 5 and drops the others (Backlog estimate). Reports come with
  // every burst, every estimate is read back against the model in each frame from the commit
  // on, and the grants of the kept allocations are held to what their reports could ask for.

  localparam int KEEP_ALLOCS = 24;

  int keep_load_frame;  // loads set in this frame, so words arrive from the next frame start
  longint keep_granted[KEEP_ALLOCS];
  longint keep_excess[KEEP_ALLOCS];  // largest words granted beyond those queued two frames before
  int keep_excess_frame[KEEP_ALLOCS];
  int keep_tallied;  // last map frame added to keep_granted
  int keep_swap;
  int keep_gap[KEEP_ALLOCS];  // a map planned before the swap without a grant, -1 if none

  // Model estimates seen while one allocation's context is read, and when each estimate last
  // changed. A block applies a report some cycles after the model does.
  bit keep_on = 1'b0;
  int keep_watch = -1;
  int keep_seen[$];
  int keep_est[KEEP_ALLOCS];
  longint keep_est_cycle[KEEP_ALLOCS];

  always @(posedge clk)
    if (keep_on) begin
      for (int a = 0; a < KEEP_ALLOCS; a++)
        if (int'(sb.model.est[a]) != keep_est[a]) begin
          keep_est[a] = sb.model.est[a];
          keep_est_cycle[a] = cycle;
        end
      if (keep_watch >= 0 && !(keep_est[keep_watch] inside {keep_seen})) keep_seen.push_back(keep_est[keep_watch]);
    end

  function automatic bit keep_kept(int a);
    return (a >= 8 && a < 12) || (a >= 16 && a < 20);
  endfunction

  function automatic int keep_load(int a);
    return 150 + 25 * a;
  endfunction

  // The grant of map t can follow only reports up to frame t - 2, the last frame whose
  // cutoff run plans t.
  function automatic longint keep_queued(int a, int t);
    return (t > keep_load_frame) ? longint'(keep_load(a)) * (t - keep_load_frame) : 0;
  endfunction

  function automatic void keep_tally(int last);
    for (int t = keep_tallied + 1; t <= last; t++) begin
      int slot = t % sink.RING;
      longint earlier[KEEP_ALLOCS] = keep_granted;
      if (sink.map_frame[slot] != t || sink.map_aborted[slot]) fail($sformatf("map %0d not delivered whole", t));
      else
        for (int g = 0; g < sink.map_ngrant[slot]; g++)
          if (sink.grant_alloc[slot][g] < KEEP_ALLOCS) keep_granted[sink.grant_alloc[slot][g]] += sink.grant_len[slot][g];
      for (int a = 0; a < KEEP_ALLOCS; a++) begin
        if (!keep_kept(a)) continue;
        if (keep_granted[a] - keep_queued(a, t - 2) > keep_excess[a]) begin
          keep_excess[a] = keep_granted[a] - keep_queued(a, t - 2);
          keep_excess_frame[a] = t;
        end
        if (t >= keep_swap - 3 && t <= keep_swap + 1 && keep_granted[a] == earlier[a] && keep_gap[a] < 0) keep_gap[a] = t;
      end
      keep_tallied = t;
    end
  endfunction

  task automatic keep_est_expect(int a, string when);
    bit [31:0] word;
    while (cycle - keep_est_cycle[a] < 500) @(posedge clk);
    keep_seen = '{keep_est[a]};
    keep_watch = a;
    reg_write(REG_TBL_CMD, {1'b0, 12'h0, 3'(TBL_ACTX), 6'h0, 10'(a)});
    reg_read(REG_TBL_DATA0, word);
    keep_watch = -1;
    if (!(int'(word[23:0]) inside {keep_seen}))
      fail($sformatf("%s: allocation %0d estimate %0d, model %p", when, a, word[23:0], keep_seen));
  endtask

  // Every enabled estimate after the frame's reports and again after the cutoff run.
  task automatic keep_estimates(int last);
    while (tb_frame <= last) begin
      int f = tb_frame;
      for (int round = 0; round < 2; round++) begin
        wait_frame_cycle(f, round == 0 ? cutoff_now() - 8000 : cutoff_now() + 9000);
        for (int a = 0; a < KEEP_ALLOCS; a++) begin
          if (!sh_sla[a].en) continue;
          swap_quiet_time();
          if (tb_frame != f) break;
          keep_est_expect(a, $sformatf("frame %0d", f));
        end
      end
      keep_tally(tb_frame);
      wait_frame(f + 1);
    end
  endtask

  task automatic test_swap_keep();
    int sf;
    int first[6] = '{0, 4, 8, 12, 16, 20};
    int checked = 0;

    start_up();
    pop.place_onus(sh_teq);
    global_write(REG_POLL, 0);
    for (int o = 0; o < 6; o++) begin
      swap_onu(o, first[o], 4);
      for (int a = first[o]; a < first[o] + 4; a++)
        if (o == 5) sla_set(a, 0, 64 * 100, 8000, 8, o);
        else sla_set(a, 0, 64 * 1000, 5000, 0, o);
    end
    commit(1'b1, 0, -1, sf);
    wait_frame_cycle(service_frame(sf, 6), 1000);

    // loads, then one report each to start the grants
    keep_load_frame = tb_frame;
    keep_tallied = tb_frame;
    keep_swap = 1 << 30;
    for (int a = 0; a < KEEP_ALLOCS; a++) begin
      keep_granted[a] = 0;
      keep_gap[a] = -1;
      keep_excess[a] = -1000000;
      keep_est[a] = sb.model.est[a];
      keep_est_cycle[a] = cycle;
      if (a >= 20) pop.saturate(a);
      else pop.load[a] = 64 * keep_load(a);
    end
    keep_on = 1'b1;

    // A second report, before the first grant, gives a grant in every frame, so each burst
    // brings the next report. With one report, grants of two frames' words come every
    // other frame, and a dropped entry of the frame between holds no words.
    for (int k = 0; k < 2; k++) begin
      wait_frame_cycle(tb_frame + 1, 3000);
      for (int a = 0; a < KEEP_ALLOCS; a++) rpt.push(pop.report_beat(a, a / 4, tb_frame, pop.occ[a]));
    end
    wait_frame(tb_frame + 3);
    keep_tally(tb_frame);

    // moves and the new block of ONU 3
    swap_onu(0, 0, 3);
    swap_onu(1, 3, 5);
    swap_onu(3, 13, 3);
    sla_set(3, 0, 64 * 1000, 5000, 0, 1);
    begin
      sla_t s = sh_sla[12];
      s.en = 1'b0;
      sla_write(12, s);
    end
    sla_set(9, 0, 64 * 900, 4000, 0, 2);

    commit_start();
    sf = commit_sf;
    keep_swap = sf;
    fork
      commit_finish();
      keep_estimates(sf + 5);
    join
    note($sformatf("allocation 3 on ONU 1 and ONU 3 on 13..15 from swap frame %0d", sf));
    wait_frame(sf + 9);
    keep_tally(sf + 9);
    keep_on = 1'b0;

    // no kept allocation granted beyond its reports
    for (int a = 0; a < KEEP_ALLOCS; a++) begin
      if (!keep_kept(a)) continue;
      checked++;
      note($sformatf("allocation %0d: %0d words granted to map %0d, at most %0d words over those queued two frames before (map %0d), bound 0",
                     a, keep_granted[a], keep_tallied, keep_excess[a], keep_excess_frame[a]));
      if (keep_excess[a] > 0)
        fail($sformatf("allocation %0d granted %0d words beyond its reports by map %0d", a, keep_excess[a],
                       keep_excess_frame[a]));
      if (keep_gap[a] >= 0)
        fail($sformatf("allocation %0d has no grant in map %0d, so its reports stopped before the swap", a, keep_gap[a]));
      if (keep_granted[a] < keep_queued(a, keep_tallied - 4))
        fail($sformatf("allocation %0d granted %0d words, %0d queued by frame %0d", a, keep_granted[a],
                       keep_queued(a, keep_tallied - 4), keep_tallied - 4));
    end
    if (checked != 8) fail($sformatf("%0d kept allocations checked, expected 8", checked));
  endtask
