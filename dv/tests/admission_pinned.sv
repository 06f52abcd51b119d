  // A table exactly at the admission bound of the commit check. A map with the discovery
  // window, four polls and all three pinned grants leaves pass 2 no spare word, so an
  // allocation granted less than its rate there shows a reserve that the run takes and the
  // check does not count.
  localparam int ADM_ONUS = 40;  // ONU o saturates allocation 2o
  localparam int ADM_IDLE_FIRST = 64;  // ONUs 64 to 71 own one idle allocation each
  localparam int ADM_IDLE = 8;
  localparam int ADM_EQD_MAX = 320000;

  int adm_maps = 0;
  int adm_tight = 0;  // maps with the window, every poll and every pinned grant
  int adm_windows = 0;
  int adm_worst = 0;  // largest shortfall of one map under the rate floor
  longint adm_granted[ADM_ONUS];

  // ADMISSION SUM OF THE SHADOW MIRROR
  function automatic int adm_ovh(int p);
    return prof_overhead(sh_prof[p]);
  endfunction

  function automatic longint admission_sum();
    longint sum = 0;
    int ovh_max = 0;
    int pins = 0;
    bit carries[256];
    for (int p = 0; p < 4; p++) if (adm_ovh(p) > ovh_max) ovh_max = adm_ovh(p);
    for (int a = 0; a < 1024; a++) begin
      longint rate = longint'(sh_sla[a].fixed) + sh_sla[a].assured;
      if (!sh_sla[a].en || sh_onu[sh_sla[a].onu].mode == MODE_OFF) continue;
      sum += (rate + 63) / 64;
      if (rate > 0) carries[sh_sla[a].onu] = 1'b1;
    end
    for (int o = 0; o < 256; o++) if (carries[o]) sum += adm_ovh(sh_onu[o].prof);
    for (int s = 0; s < 32; s++)
      if (pin_en[s]) begin
        sum += pin_size[s] + adm_ovh(sh_onu[sh_sla[pin_alloc[s]].onu].prof);
        pins++;
      end
    sum += (pins + 1) * ovh_max;
    sum += sh_qw;
    sum += longint'(sh_poll[15:8]) * (sh_poll[31:16] + ovh_max);
    return sum;
  endfunction

  // Rate of saturated allocation 2o in words per frame, 6 fractional bits, split so that
  // allocation 0 has a fraction of 1/64 and allocation 2 a fixed and an assured part whose
  // fractions add up to a whole word.
  function automatic void adm_rate(int o, int words, output int fixed, output int assured);
    fixed = 0;
    assured = 64 * words;
    if (o == 0) assured = 64 * (words - 1) + 1;
    if (o == 1) begin
      fixed = 64 * 50 + 32;
      assured = 64 * (words - 51) + 32;
    end
  endfunction

  // Notices that fill every enabled pinned slot in maps first to last, each sent four frames ahead.
  task automatic pinned_fill(int first, int last);
    for (int t = first; t <= last; t++) begin
      wait_frame_cycle(t - 4, 1000);
      for (int s = 0; s < 32; s++)
        if (act_en[s]) void'(ntc.push(notice_beat(act_alloc[s], t, act_size[s])));
    end
  endtask

  // PER-MAP CHECK
  // The fixed and assured fractions of allocation 2 can ask one word above the bound in a
  // map, so the last allocation of pass 2 may get one word less there and catch up later.
  function automatic void adm_map(int t);
    int k = t % sink.RING;
    int words[ADM_ONUS];
    int polls = 0;
    int pinned = 0;
    bit window = 1'b0;
    if (sink.map_frame[k] != t || sink.map_aborted[k]) begin
      fail($sformatf("map %0d not delivered", t));
      return;
    end
    adm_maps++;
    for (int o = 0; o < ADM_ONUS; o++) words[o] = 0;
    for (int g = 0; g < sink.map_ngrant[k]; g++) begin
      int a = sink.grant_alloc[k][g];
      if (sink.grant_pinned[k][g]) begin
        int s = act_slot(a);
        int start = act_offset[s] + adm_ovh(sh_onu[sh_sla[a].onu].prof);
        pinned++;
        if (s < 0 || sink.grant_start[k][g] != start || sink.grant_len[k][g] != act_size[s])
          fail($sformatf("map %0d pinned grant of allocation %0d at word %0d with %0d words, slot %0d wants word %0d with %0d",
                         t, a, sink.grant_start[k][g], sink.grant_len[k][g], s, start, act_size[s]));
      end else if (a < 2 * ADM_ONUS && a % 2 == 0) words[a/2] += sink.grant_len[k][g];
      else if (a >= 128 && a < 128 + ADM_IDLE) polls++;
    end
    for (int w = 0; w < sink.map_nwin[k]; w++) if (sink.win_kind[k][w] == RT_DISCOVERY) window = 1'b1;
    if (NOTICE_EN != 0 && pinned != 3) fail($sformatf("map %0d holds %0d pinned grants, not 3", t, pinned));
    if (NOTICE_EN == 0 && pinned != 0) fail($sformatf("map %0d holds %0d pinned grants without the notice queue", t, pinned));
    if (polls > sh_poll[15:8]) fail($sformatf("map %0d polls %0d idle allocations, POLL_LIMIT is %0d", t, polls, sh_poll[15:8]));
    if (window) adm_windows++;
    if (window && polls == sh_poll[15:8] && pinned == 3) adm_tight++;
    for (int o = 0; o < ADM_ONUS; o++) begin
      int floor_words = sh_sla[2*o].fixed / 64 + sh_sla[2*o].assured / 64;
      adm_granted[o] += words[o];
      if (floor_words - words[o] > adm_worst) adm_worst = floor_words - words[o];
      if (words[o] < floor_words - 1)
        fail($sformatf("map %0d grants allocation %0d %0d words, its rate floor is %0d (window %0d, polls %0d)", t, 2 * o,
                       words[o], floor_words, window, polls));
    end
  endfunction

  task automatic test_admission_pinned();
    localparam int WINDOW = 30;
    localparam int QW = (ADM_EQD_MAX + 31) / 32 + 128 + 8;  // profile 0, no response time, no spread
    int sf;
    int ready;
    int first;
    int last;
    int spare;
    int reason;
    int index;
    longint sum;
    sla_t s;

    start_up();

    // profiles, polling and the quiet-window allowance
    profile_write(1, prof_make(8, 16, 8, 60, 8, 20));
    global_write(REG_POLL, {16'd16, 8'd4, 8'd2});
    global_write(REG_EQD_MAX, ADM_EQD_MAX);
    global_write(REG_QW_ALLOW, QW);
    reg_write(REG_DISC_PERIOD, 1);

    // ONUs
    pop.place_onus(sh_teq);
    for (int o = 0; o < ADM_ONUS; o++) onus_preset(o, 1, 2, o % 2);
    onus_preset(60, 1, 1, 0, 120);
    onus_preset(61, 1, 1, 1, 122);
    onus_preset(ADM_IDLE_FIRST, ADM_IDLE, 1, 0, 128);
    sla_set(1, 0, 0, 100000, 0, 0);
    sla_set(120, 0, 0, 100000, 0, 60);
    sla_set(122, 0, 0, 100000, 0, 61);
    for (int a = 128; a < 128 + ADM_IDLE; a++) sla_set(a, 0, 0, 100000, 0, ADM_IDLE_FIRST + a - 128);

    // pinned slots, out of OFFSET order and clear of the window at the frame end
    pin_write(0, 30000, 20000, 120);
    pin_write(1, 70000, 4000, 122);
    pin_write(2, 6000, 1000, 1);

    // the rest of the frame as rates of the saturated allocations
    for (int o = 0; o < ADM_ONUS; o++) sh_sla[2*o] = '{0, 64, 100000, 8 + 8 * (o % 4), o, 1'b1};
    spare = 100000 - admission_sum();
    for (int o = 0; o < ADM_ONUS; o++) begin
      int fixed;
      int assured;
      adm_rate(o, 1 + spare / ADM_ONUS + (o < spare % ADM_ONUS), fixed, assured);
      sla_set(2 * o, fixed, assured, 100000, 8 + 8 * (o % 4), o);
      pop.saturate(2 * o);
    end
    sum = admission_sum();
    note($sformatf("admission sum %0d with QW_ALLOW %0d, %0d words of rates over %0d allocations", sum, QW,
                   spare + ADM_ONUS, ADM_ONUS));
    if (sum != 100000) fail($sformatf("table built with an admission sum of %0d", sum));
    wait_cycles(50);
    sb.model.ref_check(reason, index);
    if (reason != 0) fail($sformatf("the model refuses the table at the bound with reason %0d", reason));
    commit(1'b1, 0, -1, sf);
    pins_swapped();
    ready = service_frame(sf, ADM_IDLE_FIRST + ADM_IDLE);

    // one word over the bound
    s = sh_sla[2*(ADM_ONUS-1)];
    s.assured += 64;
    sla_write(2 * (ADM_ONUS - 1), s);
    if (admission_sum() != 100001) fail($sformatf("admission sum %0d after one more word", admission_sum()));
    commit_model_refusal(RSN_ADMISSION, "one word over the admission bound");
    s.assured -= 64;
    sla_write(2 * (ADM_ONUS - 1), s);

    // every slot filled, every ONU backlogged without waiting for its first poll
    wait_frame(ready);
    for (int o = 0; o < ADM_ONUS; o++) rpt.push(pop.report_beat(2 * o, o, tb_frame, pop.occ[2*o]));
    first = tb_frame + 6;
    last = first + WINDOW - 1;
    ntc_tally_on = 1'b1;
    fork
      pinned_fill(tb_frame + 5, last + 1);
    join_none
    for (int o = 0; o < ADM_ONUS; o++) adm_granted[o] = 0;
    for (int t = first; t <= last; t++) begin
      wait_frame(t - 1);
      adm_map(t);
    end

    // rates over the window
    $display("alloc  rate words/frame  granted words/frame  shortfall");
    for (int o = 0; o < ADM_ONUS; o++) begin
      real rate = real'(sh_sla[2*o].fixed + sh_sla[2*o].assured) / 64.0;
      real got = real'(adm_granted[o]) / WINDOW;
      $display("%5d  %16.2f  %19.2f  %9.2f", 2 * o, rate, got, (got < rate) ? rate - got : 0.0);
      if (got < rate - 1.0)
        fail($sformatf("allocation %0d granted %0.2f words per frame, rate %0.2f", 2 * o, got, rate));
    end
    $display("%0d maps, %0d with a discovery window, %0d with the window, every poll and every pinned grant",
             adm_maps, adm_windows, adm_tight);
    $display("largest shortfall of one map under the rate floor: %0d words", adm_worst);
    if (adm_windows == 0) fail("no discovery window in the measured maps");
    if (NOTICE_EN != 0 && adm_tight == 0) fail("no measured map used every reserve of the admission sum");

    // notices and maps
    wait_frame(tb_frame + 2);
    if (NOTICE_EN != 0) begin
      longint misses = 0;
      notice_counters_check();
      for (int c = 0; c < pk_ref_pkg::REF_NTC_CAUSES; c++) misses += sb.model.ntc.miss[c];
      if (misses != 0) fail($sformatf("%0d notices missed their pinned grant", misses));
      if (ntc_pinned_grants == 0) fail("no pinned grant in any map");
    end
    counter_expect(CNT_MAP_ABORT, 0, "MAP_ABORT");
    counter_expect(CNT_DEADLINE_MISS, 0, "DEADLINE_MISS");
    brx.print_summary();
  endtask
