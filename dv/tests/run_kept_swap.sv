  // KEPT CUTOFF ACROSS A SWAP
  // In each pass a commit waits for superframe start C. The run of frame A = C - 2 starts at
  // its cutoff under backlog, a first slip enters frame B = C - 1, whose cutoff is kept behind
  // that run, and a second slip enters C before the run ends, so the banks swap while the
  // cutoff of B is kept. The run of A then ends inside the swap hold, the kept run of B starts
  // and is still going at the cutoff of C, which is kept in turn. The run of B must plan from
  // the tables and the grant-enable vector of its own cutoff. Its map is discarded, so only
  // the state it leaves shows this, in the later maps and in the allocation contexts.
  //
  // The run ends are seen on RPT_ACCEPTED. A report accepted during a run is applied only
  // when that run ends, so one probe report is placed after each cutoff: P0 after that of
  // A - 1 measures a run, P1 after that of A shows the end of run A, P2 after that of B the
  // end of run B, and P3 after that of C the end of run C. The probes go to ONU 63, whose
  // entry no commit changes, so they are valid under either bank.
  localparam int KEPT_ONUS = 64;
  localparam int KEPT_ALLOCS = 16;
  localparam int KEPT_PASSES = 3;
  localparam int KEPT_PROBE = 1008;  // first allocation of ONU 63
  localparam int KEPT_OCC = 1 << 20;
  int kept_slip1[KEPT_PASSES] = '{60, 300, 900};  // first slip, cycles after the cutoff of A
  int kept_margin[KEPT_PASSES] = '{300, 1000, 1700};  // second slip, cycles before run A is due to end
  bit kept_preset[KEPT_PASSES] = '{1'b0, 1'b0, 1'b1};  // the commit also moves the PRESET of ONUs 0 to 62
  int kept_set = 0;  // SLA set of the shadow bank
  int kept_made = 0;

  // RPT_ACCEPTED reads of one pass
  longint kept_issue[$];
  longint kept_done[$];
  int kept_value[$];
  longint kept_status_at;
  bit [31:0] kept_status;
  bit kept_status_read;

  bit kept_maps_on = 1'b0;
  longint kept_header_cycle[int];

  always @(posedge clk)
    if (kept_maps_on && !rst && m_map_tvalid && m_map_tready && m_map_tdata[63:60] == RT_HEADER)
      kept_header_cycle[m_map_tdata[31:0]] = cycle;

  // Two SLA sets with the same ONU, FIRST and COUNT, so a swap between them keeps every history.
  task automatic kept_tables(int set);
    for (int a = 0; a < KEPT_ONUS * KEPT_ALLOCS; a++)
      if (set == 0) sla_set(a, 0, (a % 4 == 0) ? 64 * ((a / 4) % 5) : 0, 400, 1 + (7 * a) % 50, a / KEPT_ALLOCS);
      else sla_set(a, 0, (a % 4 == 1) ? 64 * (5 + (a / 4) % 16) : 0, 150 + (37 * a) % 500, 50 - (7 * a) % 50,
                   a / KEPT_ALLOCS);
    kept_set = set;
  endtask

  // Shadow bank of pass p. The table writes take about two frames, so they follow the swap
  // before.
  task automatic kept_shadow(int p);
    kept_tables(1 - kept_set);
    if (p == 1) global_write(REG_CUTOFF, 0);
    if (kept_preset[p])
      for (int o = 0; o < KEPT_ONUS - 1; o++) begin
        onu_t e = sh_onu[o];
        onu_delay(o, pop.eqd_req[o] + 640);
        e.preset = pop.eqd_req[o];
        onu_write(o, e);
      end
  endtask

  task automatic kept_slip(longint s);
    slip_realign(s);
    while (cycle < s + 2) @(posedge clk);
    brx.clear();
    sink.last_frame = -1;
  endtask

  // Reads RPT_ACCEPTED until it reaches want or the cycle limit, and STATUS once after cycle
  // kept_status_at.
  task automatic kept_poll(longint limit, int want);
    bit [31:0] value;
    longint issued;
    do begin
      if (!kept_status_read && cycle >= kept_status_at) begin
        reg_read(REG_STATUS, kept_status);
        kept_status_read = 1'b1;
      end
      issued = cycle;
      counter_read(CNT_RPT_ACCEPTED, value);
      kept_issue.push_back(issued);
      kept_done.push_back(cycle);
      kept_value.push_back(value);
    end while (value < want && cycle < limit);
  endtask

  // The count reached n after the last read below n was issued, less the 8 cycles a counter
  // may lag, and by the end of the first read at n or above.
  function automatic longint kept_below(int n);
    longint at = -1;
    foreach (kept_value[i]) if (kept_value[i] < n) at = kept_issue[i];
    return at;
  endfunction

  function automatic longint kept_reached(int n);
    foreach (kept_value[i]) if (kept_value[i] >= n) return kept_done[i];
    return -1;
  endfunction

  function automatic string kept_map(int t);
    int k = t % sink.RING;
    if (!kept_header_cycle.exists(t)) return "none";
    if (sink.map_frame[k] != t) return "header only";
    if (sink.map_aborted[k]) return $sformatf("aborted, %0d records", sink.map_records[k]);
    return $sformatf("%0d grants", sink.map_ngrant[k]);
  endfunction

  // One allocation of every ONU against the model, with no run or report in progress. Those
  // of ONUs 0 to 62 whose history holds a grant for frame t are counted.
  task automatic kept_contexts(string where, int t, output int granted);
    granted = 0;
    for (int o = 0; o < KEPT_ONUS; o++) begin
      int a = KEPT_ALLOCS * o + (5 * o) % KEPT_ALLOCS;
      bit [127:0] entry;
      bit [127:0] want;
      table_read(TBL_ACTX, a, entry);
      want = sb.model.ref_alloc_ctx(a);
      if (entry[115:0] != want[115:0])
        fail($sformatf("%s: allocation %0d estimate %0d history 0x%015h, model estimate %0d history 0x%015h", where, a,
                       entry[23:0], entry[115:56], want[23:0], want[115:56]));
      if (o < KEPT_ONUS - 1 && t >= 0 && entry[56+20*(t%3)+17+:3] == 3'(t) && entry[56+20*(t%3)+:17] != 0) granted++;
    end
  endtask

  task automatic kept_pass(int p);
    int c = 24 + 8 * p;
    int a = c - 2;
    int b = c - 1;
    int cutoff;
    int mismatches;
    int errors = err_count;
    int aborted;
    longint unsigned taken;
    longint unsigned swaps = sb.model.count.swaps;
    longint unsigned dropped = sb.model.kept_dropped;
    longint c_cal;
    longint r_cal;
    longint c0;
    longint s1;
    longint s2;
    longint cut_c;
    longint a_end;
    longint b_end;
    longint c_end;
    int granted;
    int foreign = 0;
    bit [31:0] value;
    string where = $sformatf("pass %0d", p);

    // COMMIT FOR SUPERFRAME C
    wait_frame(c - 7);
    commit_start();
    if (commit_sf != c) abort_test($sformatf("%s: commit for superframe %0d, expected %0d", where, commit_sf, c));
    wait_cycles(4000);
    flags_read(value);
    if (value[FL_REFUSED]) abort_test($sformatf("%s: commit refused", where));
    reg_read(REG_CTRL, value);
    if (!value[0]) fail($sformatf("%s: CTRL.COMMIT reads 0 before superframe start %0d", where, c));
    epoch_push(c);

    // one report of about 2^20 words from every allocation once its ONU is in service
    if (p == 0) begin
      wait_frame_cycle(service_frame(8, KEPT_ONUS), 30000);
      for (int o = 0; o < KEPT_ONUS; o++)
        if (sb.model.onu_state[o] != pk_ref_pkg::REF_OST_SERVICE) fail($sformatf("ONU %0d not in service", o));
      for (int k = 0; k < KEPT_ONUS * KEPT_ALLOCS; k++) rpt.push(pop.report_beat(k, k / KEPT_ALLOCS, tb_frame, KEPT_OCC + 37 * k));
    end

    wait_frame_cycle(a - 2, 60000);
    counters_clear();
    reg_write(REG_FLAGS, 32'h7_FFFF);
    aborted = sink.maps_aborted;
    mismatches = sb.errors;
    taken = sb.model.count.rpt_accepted;

    // LENGTH OF A RUN
    // The run of frame A - 1 plans from the same tables under the same backlog as that of A.
    cutoff = ep_cutoff[epoch_of_run(a)];
    c_cal = frame_start(a - 1) + cutoff;
    rpt.directed_add(pop.report_beat(KEPT_PROBE, KEPT_ONUS - 1, a - 1, KEPT_OCC), c_cal + 10);
    wait_frame(a - 1);
    kept_issue.delete();
    kept_done.delete();
    kept_value.delete();
    kept_status_read = 1'b1;
    kept_poll(c_cal + 12000, 1);
    rpt.directed_wait();
    r_cal = kept_reached(1) - c_cal;
    if (kept_reached(1) < 0 || !rpt.dir_accepted[0]) abort_test($sformatf("%s: run of frame %0d not seen to end", where, a - 1));
    sb.model.run_min = 2000;
    sb.model.run_max = int'(r_cal) + 150;

    // TWO SLIPS IN THE RUN OF A
    // The second comes kept_margin cycles before the run is due to end, so the swap hold ends
    // 2,048 - kept_margin cycles after it.
    c0 = frame_start(a) + cutoff;
    s1 = c0 + kept_slip1[p];
    s2 = c0 + r_cal - kept_margin[p];
    cut_c = s2 + pk_ref_pkg::REF_SWAP_HOLD;
    if (cut_c < c0 + sb.model.run_max) abort_test($sformatf("%s: cutoff of frame %0d inside the model's run length", where, c));
    rpt.directed_add(pop.report_beat(KEPT_PROBE + 1, KEPT_ONUS - 1, a, KEPT_OCC), c0 + 10);
    rpt.directed_add(pop.report_beat(KEPT_PROBE + 2, KEPT_ONUS - 1, b, KEPT_OCC), s1 + 30);
    rpt.directed_add(pop.report_beat(KEPT_PROBE + 3, KEPT_ONUS - 1, c, KEPT_OCC), cut_c + 30);
    wait_frame_cycle(a, cutoff + 2);
    kept_issue.delete();
    kept_done.delete();
    kept_value.delete();
    kept_status_at = s2 + 16;
    kept_status_read = 1'b0;
    kept_maps_on = 1'b1;
    fork
      begin
        sink.discarded_through = a + 2;
        kept_slip(s1);
        sink.discarded_through = b + 2;
        kept_slip(s2);
      end
      kept_poll(cut_c + 30000, 4);
    join
    rpt.directed_wait();
    for (int i = 0; i < 3; i++)
      if (!rpt.dir_accepted[i]) fail($sformatf("%s: probe report P%0d not accepted at its cycle", where, i + 1));
    if (tb_frame != c) fail($sformatf("%s: frame %0d after the slips, expected %0d", where, tb_frame, c));

    // RUN ENDS
    a_end = kept_reached(2);
    b_end = kept_reached(3);
    c_end = kept_reached(4);
    if (kept_below(2) - 8 <= s2 + 2)
      fail($sformatf("%s: run of frame %0d not seen in progress after the swap (last read without P1 issued %0d cycles after the strobe)",
                     where, a, kept_below(2) - s2));
    if (a_end < 0 || a_end >= cut_c)
      fail($sformatf("%s: run of frame %0d not seen to end before the cutoff of frame %0d", where, a, c));
    if (kept_below(3) - 8 <= cut_c)
      fail($sformatf("%s: kept run of frame %0d not seen in progress at the cutoff of frame %0d", where, b, c));
    if (b_end < 0 || c_end < 0)
      fail($sformatf("%s: runs of frames %0d and %0d not seen to end (RPT_ACCEPTED %0d)", where, b, c, kept_value[$]));
    if (!kept_status_read || kept_status[3] == commit_status[3] || !kept_status[4])
      fail($sformatf("%s: STATUS 0x%08h just after the swap, expected the other bank and DBA busy", where, kept_status));
    if (err_count == errors) kept_made++;

    // MAPS
    // The maps of A and B may be sent only as a header and an aborted trailer. That of C
    // follows the run of B.
    wait_frame_cycle(c + 1, 30000);
    kept_maps_on = 1'b0;
    for (int t = a + 2; t <= b + 2; t++) begin
      int k = t % sink.RING;
      if (kept_header_cycle.exists(t) && !(sink.map_frame[k] == t && sink.map_aborted[k] && sink.map_records[k] == 0))
        fail($sformatf("%s: map %0d of a discarded frame sent as %s", where, t, kept_map(t)));
    end
    if (!kept_header_cycle.exists(c + 2)) fail($sformatf("%s: no header of map %0d", where, c + 2));
    else if (kept_header_cycle[c+2] < kept_below(3) - 8)
      fail($sformatf("%s: header of map %0d %0d cycles before the kept run of frame %0d ended", where, c + 2,
                     kept_below(3) - kept_header_cycle[c+2], b));
    foreach (kept_header_cycle[t])
      if (kept_header_cycle[t] > s1 && (t < a + 2 || t > c + 3))
        fail($sformatf("%s: header of map %0d after the first slip", where, t));
    if (sb.model.count.swaps != swaps + 1) fail($sformatf("%s: the model swapped %0d times", where, sb.model.count.swaps - swaps));
    if (sb.model.kept_dropped != dropped) fail($sformatf("%s: the model dropped a kept cutoff", where));
    // The kept run of B grants ONUs 0 to 62, also when they left service at the swap.
    kept_contexts(where, b + 2, granted);
    if (granted == 0) fail($sformatf("%s: no allocation of ONUs 0 to 62 read holds a grant of the kept run for frame %0d", where, b + 2));
    flags_read(value);
    if (!value[FL_SWAPPED]) fail($sformatf("%s: SWAPPED not set", where));
    reg_read(REG_CTRL, value);
    if (value[0]) fail($sformatf("%s: CTRL.COMMIT still 1 in frame %0d", where, c + 1));
    if (p + 1 < KEPT_PASSES) kept_shadow(p + 1);

    wait_frame_cycle(c + 3, 30000);
    for (int t = c + 2; t <= c + 4; t++) begin
      int k = t % sink.RING;
      if (sink.map_frame[k] != t || sink.map_aborted[k] || sink.map_ngrant[k] == 0)
        fail($sformatf("%s: map %0d not delivered with grants (%s)", where, t, kept_map(t)));
    end

    // After a PRESET change the cutoff of C finds ONU 63 alone in service.
    for (int g = 0; g < sink.map_ngrant[(c + 2) % sink.RING]; g++)
      if (sink.grant_onu[(c + 2) % sink.RING][g] != KEPT_ONUS - 1) foreign++;
    if (kept_preset[p] && foreign != 0)
      fail($sformatf("%s: map %0d grants %0d allocations of ONUs that left service at the swap", where, c + 2, foreign));
    if (!kept_preset[p] && foreign == 0) fail($sformatf("%s: map %0d grants ONU 63 alone", where, c + 2));
    counter_expect(CNT_SLIP, 2, "SLIP");
    counter_expect(CNT_DEADLINE_MISS, 0, "DEADLINE_MISS");
    counter_expect(CNT_MAP_ABORT, sink.maps_aborted - aborted, "MAP_ABORT");
    counter_expect(CNT_RPT_ACCEPTED, 4, "RPT_ACCEPTED");
    if (sb.model.count.rpt_accepted - taken != 4)
      fail($sformatf("%s: the model applied %0d probe reports, expected 4", where, sb.model.count.rpt_accepted - taken));
    if (sb.errors != mismatches) fail($sformatf("%s: %0d scoreboard mismatches", where, sb.errors - mismatches));

    $display("%4d  %6d  %5d  %6d  %5d  %6d  %6d  %6d  %6d  %6d  %-18s  %-7s  %-10s  %7d", p, cutoff, kept_slip1[p],
             s2 - c0, r_cal, a_end - c0, cut_c - c0, b_end - c0, c_end - c0,
             kept_header_cycle.exists(c + 2) ? kept_header_cycle[c+2] - c0 : -1, kept_map(a + 2), kept_map(b + 2),
             kept_map(c + 2), granted);
  endtask

  task automatic test_run_kept_swap();
    int sf;
    int granted;
    start_up();
    reg_write(REG_MISS_LIMIT, 0);
    global_write(REG_CUTOFF, 1);
    global_write(REG_DEADLINE, 30000);
    global_write(REG_POLL, 0);
    global_write(REG_STALE, 0);
    pop.place_onus(sh_teq);
    onus_preset(0, KEPT_ONUS, KEPT_ALLOCS, 0);
    kept_tables(0);
    commit(1'b1, 0, -1, sf);
    if (sf != 8) abort_test($sformatf("first commit swapped in frame %0d, expected 8", sf));
    for (int o = 0; o < KEPT_ONUS; o++) pop.silent[o] = 1'b1;
    pop.reports_on = 1'b0;
    kept_shadow(0);

    $display("Cycles from the cutoff of frame A. Run ends are the first RPT_ACCEPTED read showing their probe.");
    $display("Granted counts the allocations read back, of ONUs 0 to 62, with a grant of the kept run of B.");
    $display("pass  cutoff  slip1   slip2    run   A end   C cut   B end   C end  hdr C+2  map A+2             map B+2  map C+2     granted");
    for (int p = 0; p < KEPT_PASSES; p++) kept_pass(p);

    // ONUs 0 to 62 back in service after the PRESET change, and the maps of their return
    for (int o = 0; o < KEPT_ONUS; o++) wait_onu_state(o, pk_ref_pkg::REF_OST_SERVICE, 16, "in service");
    wait_frame_cycle(tb_frame + 3, 30000);
    kept_contexts("end", -1, granted);
    note($sformatf("%0d of %0d passes kept the cutoff of B across the swap, %0d maps seen, %0d records checked", kept_made,
                   KEPT_PASSES, sink.maps_seen, sb.records_checked));
    if (kept_made != KEPT_PASSES) fail($sformatf("%0d of %0d passes made the case", kept_made, KEPT_PASSES));
  endtask
