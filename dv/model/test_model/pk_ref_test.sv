module pk_ref_test;
  import pk_ref_pkg::*;

  int failures = 0;
  int checks = 0;
  string failed_case = "";
  string case_name;

  pk_ref_model model;
  int unsigned frame;
  longint cycle0;
  int phase;

  // CHECKS
  function automatic void check(string what, longint unsigned seen, longint unsigned want);
    checks++;
    if (seen == want) return;
    $display("  %s: %s is %0d (0x%0h), expected %0d (0x%0h)", case_name, what, seen, seen, want,
             want);
    if (failures == 0) failed_case = case_name;
    failures++;
  endfunction

  function automatic void check_map(ref_map m, bit [63:0] want[$]);
    bit [31:0] crc = ref_crc32(want);
    int records = want.size() - 1;
    want.push_back({4'hF, 12'd0, 16'(records), crc});
    check($sformatf("map %0d length", m.frame), m.beats.size(), want.size());
    foreach (want[i])
      if (i < m.beats.size()) check($sformatf("map %0d beat %0d", m.frame, i), m.beats[i], want[i]);
  endfunction

  function automatic void check_strobe(ref_map m, int index, ref_strobe_kind_e kind, int word,
                                       longint cycle, bit lane);
    string what = $sformatf("map %0d strobe %0d", m.frame, index);
    if (index >= m.strobes.size()) begin
      check({what, " present"}, 0, 1);
      return;
    end
    check({what, " kind"}, m.strobes[index].kind, kind);
    check({what, " word"}, longint'(m.strobes[index].word), longint'(word));
    check({what, " cycle"}, m.strobes[index].cycle, cycle);
    check({what, " lane"}, m.strobes[index].lane, lane);
  endfunction

  // RECORDS
  function automatic bit [63:0] header(int unsigned t);
    return {4'h1, 28'd0, t};
  endfunction

  function automatic bit [63:0] eqd(int onu, int value);
    return {4'h7, 8'(onu), 30'd0, 22'(value)};
  endfunction

  function automatic bit [63:0] burst(int onu, int profile, int start, int length);
    return {4'h3, 8'(onu), 2'(profile), 16'd0, 17'(start), 17'(length)};
  endfunction

  function automatic bit [63:0] grant(int onu, int alloc, int start, int length);
    return {4'h2, 8'(onu), 2'd0, 10'(alloc), 6'd0, 17'(start), 17'(length)};
  endfunction

  // TABLE ENTRIES
  function automatic bit [127:0] sla(bit en, int onu, longint fixed, longint assured, int maxr,
                                     int weight);
    bit [127:0] e = '0;
    e[127] = en;
    e[103:96] = 8'(onu);
    e[95:88] = 8'(weight);
    e[80:64] = 17'(maxr);
    e[54:32] = 23'(assured);
    e[22:0] = 23'(fixed);
    return e;
  endfunction

  function automatic bit [63:0] onu_entry(int mode, int preset, int profile, int first, int count);
    bit [63:0] e = '0;
    e[60:56] = 5'(count);
    e[49:40] = 10'(first);
    e[37:36] = 2'(profile);
    e[33:32] = 2'(mode);
    e[21:0] = 22'(preset);
    return e;
  endfunction

  function automatic bit [63:0] report(int alloc, int onu, int tag, int occupancy);
    return {8'd0, 24'(occupancy), 5'd0, 3'(tag), 8'(onu), 4'd0, 12'(alloc)};
  endfunction

  // TIME
  // Frame 8 is phase A at cycle 1,000, and the phases follow A, B, C.
  function automatic void first_frame();
    frame = 8;
    cycle0 = 1000;
    phase = 0;
    model.ref_frame_start(frame, cycle0, phase);
  endfunction

  function automatic void next_frame();
    cycle0 += (phase == 0) ? 66666 : 66667;
    phase = (phase + 1) % 3;
    frame++;
    model.ref_frame_start(frame, cycle0, phase);
  endfunction

  // The tables are committed before frame 8, the EqD map for frame 10 is
  // delivered in frame 8, and frame 9 is the first frame planned with grants.
  function automatic void start_case(string name);
    case_name = name;
    model = new();
    model.ref_write_reg(12'h088, 32'h0000_0000);
  endfunction

  function automatic void bring_up();
    ref_map m;
    model.ref_commit();
    first_frame();
    m = model.ref_run(8);
    model.ref_map_delivered(10);
    next_frame();
  endfunction

  function automatic void finish_case();
    check("model call errors", model.errors, 0);
  endfunction

  // NOTICES AND PINNED GRANTS
  function automatic bit [63:0] notice(int alloc, int target, int demand);
    return {15'd0, 17'(demand), 16'(target), 4'd0, 12'(alloc)};
  endfunction

  function automatic bit [63:0] pinned(int onu, int alloc, int start, int length);
    return {4'h4, 8'(onu), 2'd0, 10'(alloc), 6'd0, 17'(start), 17'(length)};
  endfunction

  // A pinned slot at word 600 in the way of a 1,000-word fixed grant of the same ONU, which
  // is split around it, with notices that miss by each cause checked at acceptance.
  task automatic case_pinned();
    ref_map m;
    bit [63:0] want[$];
    start_case("pinned grant and a split burst");
    model.ref_write_onu(1, onu_entry(2, 0, 0, 0, 2));
    model.ref_write_sla(0, sla(1, 1, 64 * 1000, 0, 100000, 0));
    model.ref_write_sla(1, sla(1, 1, 0, 0, 100000, 0));
    model.ref_write_reg(12'h200, 32'h8000_0000 | 600);
    model.ref_write_reg(12'h204, (1 << 20) | 200);
    bring_up();

    check("notice stored", model.ref_notice(notice(1, 11, 150), 9, 1000), REF_NTC_STORED);
    check("notice added", model.ref_notice(notice(1, 11, 100), 9, 1001), REF_NTC_STORED);
    check("no slot", model.ref_notice(notice(0, 11, 100), 9, 1002), REF_NTC_NO_SLOT);
    check("reserved bit", model.ref_notice(notice(1, 11, 100) | 64'h2000, 9, 1003), REF_NTC_NO_SLOT);
    check("late", model.ref_notice(notice(1, 10, 100), 9, 1004), REF_NTC_LATE);
    check("horizon", model.ref_notice(notice(1, 27, 100), 9, 1005), REF_NTC_HORIZON);
    check("last frame of the horizon", model.ref_notice(notice(1, 26, 5), 9, 1006), REF_NTC_STORED);
    check("late at the cutoff", model.ref_notice(notice(1, 11, 100), 9, 50000), REF_NTC_LATE);

    m = model.ref_run(9);
    want = '{header(11), burst(1, 0, 0, 600), grant(1, 0, 128, 472), burst(1, 0, 600, 328),
             pinned(1, 1, 728, 200), burst(1, 0, 928, 656), grant(1, 0, 1056, 528)};
    check_map(m, want);
    check_strobe(m, 3, STB_RESET, 616, 1000 + 66666 + 66667 + 66667 + 410, 1);
    check("accepted", model.ntc.accepted, 8);
    check("late", model.ntc.miss[REF_NTC_LATE], 2);
    check("horizon", model.ntc.miss[REF_NTC_HORIZON], 1);
    check("no slot", model.ntc.miss[REF_NTC_NO_SLOT], 2);
    check("truncated", model.ntc.miss[REF_NTC_TRUNCATED], 1);
    check("pinned grant in the history", model.hist_grant[1][11 % 3], 200);
    check("last grant frame of the pinned allocation", model.last_grant[1], 11);
    model.ref_map_delivered(11);
    finish_case();
  endtask

  // Pinned words and DBA words of one allocation in a map.
  function automatic int map_words(ref_map m, int alloc, bit pinned_only);
    int words = 0;
    foreach (m.beats[i])
      if (m.beats[i][63:60] == (pinned_only ? 4'h4 : 4'h2) && m.beats[i][49:40] == alloc)
        words += m.beats[i][16:0];
    return words;
  endfunction

  // Two realigns with CUTOFF 1 within the run of frame 9. The cutoff of frame 10 is kept and
  // then replaced by that of frame 11, so frame 12 gets no run and its pinned grant expires.
  // The reports held since the cutoff of frame 10 count in the run of frame 11.
  task automatic case_kept_cutoff();
    longint s1;
    longint s2;
    ref_map m;
    start_case("kept cutoff replaced by a newer one");
    model.ref_write_reg(12'h080, 1);
    model.ref_write_onu(1, onu_entry(2, 0, 0, 0, 2));
    model.ref_write_sla(0, sla(1, 1, 0, 64 * 1000, 1000, 0));
    model.ref_write_sla(1, sla(1, 1, 0, 0, 100000, 0));
    model.ref_write_reg(12'h200, 32'h8000_0000 | 600);
    model.ref_write_reg(12'h204, (1 << 20) | 200);
    bring_up();
    model.run_min = 2000;
    model.run_max = 6000;

    // frame 9, run at once
    check("notice 11", model.ref_notice(notice(1, 11, 150), 9, 0), REF_NTC_STORED);
    check("notice 12", model.ref_notice(notice(1, 12, 120), 9, 0), REF_NTC_STORED);
    check("notice 13", model.ref_notice(notice(1, 13, 90), 9, 0), REF_NTC_STORED);
    check("report of frame 9", model.ref_report(report(0, 1, 1, 300), 9, 0), REF_RPT_OK);
    model.ref_cutoff_at(9, cycle0 + 1);
    check("map 11 planned", model.maps.size(), 1);
    check("grant of map 11", map_words(model.maps[0], 0, 0), 300);

    // first realign, cutoff kept
    s1 = cycle0 + 400;
    model.ref_slip();
    model.ref_frame_start(10, s1, 0);
    model.ref_cutoff_at(10, s1 + 1);
    check("cutoff of frame 10 kept", model.kept, 1);
    check("map 11 discarded, map 12 not planned", model.maps.size(), 0);
    check("report after the kept cutoff", model.ref_report(report(0, 1, 2, 500), 10, 50), REF_RPT_OK);
    check("estimate before it is applied", model.est[0], 0);

    // second realign, its cutoff replaces the kept one
    s2 = s1 + 300;
    model.ref_slip();
    model.ref_frame_start(11, s2, 1);
    check("report before the newer cutoff", model.ref_report(report(0, 1, 3, 700), 11, 0), REF_RPT_OK);
    model.ref_cutoff_at(11, s2 + 1);
    check("cutoff of frame 11 kept", model.kept_frame, 11);
    check("cutoffs replaced", model.kept_dropped, 1);
    check("pinned grant of frame 12 expired", model.ntc.miss[REF_NTC_EXPIRED], 1);
    check("estimate from the report before the newer cutoff", model.est[0], 700);
    check("report after the newer cutoff", model.ref_report(report(0, 1, 3, 900), 11, 100), REF_RPT_OK);
    check("no map yet", model.maps.size(), 0);

    // the header of map 13 shows that its run has ended
    model.ref_map_header(13);
    check("kept cutoff run", model.kept, 0);
    check("map 13 planned alone", model.maps.size(), 1);
    m = model.maps[0];
    check("map 13 frame", m.frame, 13);
    check("pinned words of frame 13", map_words(m, 1, 1), 90);
    check("grant of map 13 from the report before the newer cutoff", map_words(m, 0, 0), 700);
    check("report after the newer cutoff applied after its run", model.est[0], 900 - 700);
    model.ref_map_delivered(13);
    check("no other miss", model.ntc.miss[REF_NTC_TRUNCATED] + model.ntc.miss[REF_NTC_REASSIGNED] +
          model.ntc.miss[REF_NTC_DISABLED], 0);
    finish_case();
  endtask

  // CASES
  task automatic case_crc();
    bit [63:0] beats[$];
    bit [31:0] crc = 32'hFFFF_FFFF;
    string text = "123456789";
    start_case("crc32");
    for (int i = 0; i < text.len(); i++) crc = ref_crc32_byte(crc, text[i]);
    check("crc32 of 123456789", 32'(~crc), 32'hCBF4_3926);
    beats.push_back(64'd0);
    check("crc32 of eight zero bytes", ref_crc32(beats), 32'h6522_DF69);
    beats.delete();
    beats.push_back(64'h3837_3635_3433_3231);
    check("crc32 of 12345678", ref_crc32(beats), 32'h9AE0_DAAF);
    beats.delete();
    check("crc32 of nothing", ref_crc32(beats), 32'h0000_0000);
    finish_case();
  endtask

  // Fixed 10.5 words on two ONUs of different profiles, with the first EqD map
  // aborted, so service starts only after the map of frame 12 is delivered.
  task automatic case_fixed();
    ref_map m;
    bit [63:0] want[$];
    start_case("fixed rate and preset bring-up");
    model.ref_set_profile(1, {8'd150, 8'd24, 8'd40, 8'd16}, {16'd0, 8'd30, 8'd20});
    model.ref_write_onu(4, onu_entry(2, 1000, 1, 64, 1));
    model.ref_write_onu(200, onu_entry(2, 2000, 0, 0, 2));
    model.ref_write_sla(64, sla(1, 4, 672, 0, 100, 0));
    model.ref_write_sla(0, sla(1, 200, 672, 0, 100, 0));
    model.ref_write_sla(1, sla(0, 200, 6400, 0, 100, 0));
    model.ref_commit();
    first_frame();
    check("ONU 4 state after swap", model.ref_onu_ctx(4) >> 24 & 7, 2);

    m = model.ref_run(8);
    want = '{header(10), eqd(4, 1000), eqd(200, 2000)};
    check_map(m, want);
    next_frame();
    m = model.ref_run(9);
    want = '{header(11)};
    check_map(m, want);
    model.ref_map_aborted(10);
    model.ref_map_delivered(11);
    next_frame();
    m = model.ref_run(10);
    want = '{header(12), eqd(4, 1000), eqd(200, 2000)};
    check_map(m, want);
    check("ONU 4 state before delivery", model.ref_onu_ctx(4) >> 24 & 7, 2);
    model.ref_map_delivered(12);
    check("ONU 4 context after delivery", model.ref_onu_ctx(4), {37'd0, 3'd3, 2'd0, 22'd1000});
    check("ONU 200 state after delivery", model.ref_onu_ctx(200) >> 24 & 7, 3);

    // start 3 puts ONU 4 first, so its reset strobe falls in frame 12
    next_frame();
    check("start ONU", model.ref_start_onu(), 3);
    m = model.ref_run(11);
    want = '{header(13), burst(4, 1, 0, 90), grant(4, 64, 80, 10), burst(200, 0, 90, 138),
             grant(200, 0, 218, 10)};
    check_map(m, want);
    check_strobe(m, 0, STB_RESET, -94, 334270, 1);
    check_strobe(m, 1, STB_OPEN, 36, 334357, 0);
    check_strobe(m, 2, STB_CLOSE, 86, 334390, 1);
    check_strobe(m, 3, STB_RESET, 106, 334404, 0);
    check_strobe(m, 4, STB_OPEN, 178, 334452, 0);
    check_strobe(m, 5, STB_CLOSE, 226, 334484, 0);
    check("abort point of frame 13", m.abort_cycle, 334333 - 8000);
    check("allocation 64 context", model.ref_alloc_ctx(64),
          {12'd0, 20'd0, 3'd5, 17'd10, 20'd0, 16'd13, 16'd0, 24'd0});
    model.ref_map_delivered(13);

    next_frame();
    m = model.ref_run(12);
    want = '{header(14), burst(4, 1, 0, 91), grant(4, 64, 80, 11), burst(200, 0, 91, 139),
             grant(200, 0, 219, 11)};
    check_map(m, want);
    model.ref_map_delivered(14);

    next_frame();
    m = model.ref_run(13);
    want = '{header(15), burst(200, 0, 0, 138), grant(200, 0, 128, 10), burst(4, 1, 138, 90),
             grant(4, 64, 218, 10)};
    check_map(m, want);
    model.ref_map_delivered(15);
    check("DBA_CUT", model.count.dba_cut, 0);
    finish_case();
  endtask

  // Assured backlog larger than the frame: the second ONU is cut, the next run
  // starts at it and repays the words kept in its credit.
  task automatic case_assured();
    ref_map m;
    bit [63:0] want[$];
    start_case("assured with a cut");
    model.ref_write_onu(1, onu_entry(2, 0, 0, 16, 1));
    model.ref_write_onu(2, onu_entry(2, 0, 0, 32, 1));
    model.ref_write_onu(3, onu_entry(1, 0, 0, 48, 1));
    model.ref_write_sla(16, sla(1, 1, 0, 40000 * 64, 100000, 0));
    model.ref_write_sla(32, sla(1, 2, 0, 70000 * 64, 100000, 0));
    model.ref_write_sla(48, sla(1, 3, 0, 64, 100, 0));
    bring_up();
    check("report 16", model.ref_report(report(16, 1, 1, 80000), 9, 1000), REF_RPT_OK);
    check("report 32", model.ref_report(report(32, 2, 1, 80000), 9, 1001), REF_RPT_OK);
    m = model.ref_run(9);
    want = '{header(11), burst(1, 0, 0, 40128), grant(1, 16, 128, 40000),
             burst(2, 0, 40128, 59872), grant(2, 32, 40256, 59744)};
    check_map(m, want);
    check("assured credit 32", model.assured_credit[32], 656384);
    check("estimate 32", model.est[32], 20256);
    check("share", model.ref_share(), 0);
    check("start ONU", model.ref_start_onu(), 2);
    check("DBA_CUT", model.count.dba_cut, 1);
    model.ref_map_delivered(11);

    next_frame();
    m = model.ref_run(10);
    want = '{header(12), burst(2, 0, 0, 20384), grant(2, 32, 128, 20256),
             burst(1, 0, 20384, 40128), grant(1, 16, 20512, 40000)};
    check_map(m, want);
    check("assured credit 32 repaid", model.assured_credit[32], 0);
    check("start ONU", model.ref_start_onu(), 3);
    model.ref_map_delivered(12);

    // history of 16: 40,000 with tag 3 and 40,000 with tag 4
    check("report tag 2", model.ref_report(report(16, 1, 2, 100000), 10, 55000), REF_RPT_OK);
    check("estimate after tag 2", model.ref_alloc_ctx(16) & 24'hFFFFFF, 20000);
    check("last report frame", model.ref_alloc_ctx(16) >> 24 & 16'hFFFF, 10);
    check("report tag 7", model.ref_report(report(16, 1, 7, 100000), 10, 55001), REF_RPT_OK);
    check("estimate after tag 7", model.ref_alloc_ctx(16) & 24'hFFFFFF, 60000);

    // drop causes in their order
    check("reserved and range", model.ref_report(report(2000, 1, 2, 5) | 64'h1000, 10, 55002),
          REF_DROP_RSVD);
    check("range", model.ref_report(report(1024, 1, 2, 5), 10, 55003), REF_DROP_RANGE);
    check("disabled", model.ref_report(report(17, 9, 6, 5), 10, 55004), REF_DROP_DISABLED);
    check("ONU", model.ref_report(report(16, 2, 6, 5), 10, 55005), REF_DROP_ONU);
    check("inactive", model.ref_report(report(48, 3, 6, 5), 10, 55006), REF_DROP_INACTIVE);
    check("tag", model.ref_report(report(16, 1, 6, 5), 10, 55007), REF_DROP_TAG);
    check("tag N-3", model.ref_report(report(32, 2, 7, 5), 10, 55008), REF_RPT_OK);
    check("RPT_ACCEPTED", model.count.rpt_accepted, 5);
    foreach (model.count.rpt_drop[c])
      check($sformatf("drop count %0d", c), model.count.rpt_drop[c], 1);
    finish_case();
  endtask

  // One limited and one open allocation. With saturate set, the deficit of
  // the open one starts near its ceiling and pass 3 cuts it.
  task automatic case_share(bit saturate);
    ref_map m;
    bit [63:0] want[$];
    start_case(saturate ? "share with a saturated deficit" : "share, limited and open");
    model.ref_write_onu(1, onu_entry(2, 0, 0, 16, 1));
    model.ref_write_onu(2, onu_entry(2, 0, 0, 32, 1));
    model.ref_write_sla(16, sla(1, 1, 0, 0, 100000, 1));
    model.ref_write_sla(32, sla(1, 2, 0, 0, 100000, 1));
    bring_up();
    void'(model.ref_report(report(16, 1, 1, 200000), 9, 100));
    void'(model.ref_report(report(32, 2, 1, 1000), 9, 200));
    m = model.ref_run(9);
    want = '{header(11), burst(1, 0, 0, 50000), grant(1, 16, 128, 49872), burst(2, 0, 50000, 1128),
             grant(2, 32, 50128, 1000)};
    check_map(m, want);
    check("share", model.ref_share(), 64'd13073645568);
    check("deficit 16", model.deficit[16], 0);
    check("deficit 32", model.deficit[32], 0);
    check("estimate 16", model.est[16], 150128);
    model.ref_map_delivered(11);

    next_frame();
    check("report 32", model.ref_report(report(32, 2, 2, 2000), 10, 300), REF_RPT_OK);
    check("estimate 32", model.est[32], 1000);
    if (saturate) model.deficit[16] = 33554000;
    m = model.ref_run(10);
    want = '{header(12), burst(2, 0, 0, 1128), grant(2, 32, 128, 1000), burst(1, 0, 1128, 98872),
             grant(1, 16, 1256, 98744)};
    check_map(m, want);
    check("share", model.ref_share(), 64'd25885147136);
    check("estimate 16", model.est[16], 51384);
    check("deficit 16", model.deficit[16], saturate ? 8275967 : 0);
    check("start ONU", model.ref_start_onu(), saturate ? 1 : 3);
    check("DBA_CUT", model.count.dba_cut, saturate ? 1 : 0);
    finish_case();
  endtask

  // 38 ONUs of 16 one-word allocations need 608 records, so the 513th
  // allocation is cut and the next run starts at its ONU. The ONUs come into
  // service eight EqD updates a map, before a second commit enables the SLA.
  task automatic case_records();
    ref_map m;
    bit [63:0] want[$];
    int order[$];
    start_case("record limit and rotation");
    for (int o = 0; o < 38; o++) begin
      model.ref_write_onu(o, onu_entry(2, 0, 0, 16 * o, 16));
      for (int a = 16 * o; a < 16 * o + 16; a++) model.ref_write_sla(a, sla(0, o, 64, 0, 100, 0));
    end
    model.ref_commit();
    first_frame();
    for (int n = 8; n < 16; n++) begin
      if (n > 8) next_frame();
      if (n == 9) begin
        for (int a = 0; a < 16 * 38; a++) model.ref_write_sla(a, sla(1, a / 16, 64, 0, 100, 0));
        model.ref_commit();
      end
      m = model.ref_run(n);
      check($sformatf("EqD records in map %0d", n + 2), m.updates.size(),
            (n < 12) ? 8 : (n == 12) ? 6 : 0);
      check($sformatf("records in map %0d", n + 2), m.beats.size(), 2 + m.updates.size());
      model.ref_map_delivered(n + 2);
    end
    check("ONU 37 in service", model.ref_onu_ctx(37) >> 24 & 7, 3);
    check("start ONU", model.ref_start_onu(), 8);

    for (int n = 16; n <= 17; n++) begin
      int word = 0;
      order.delete();
      if (n == 16) begin
        for (int o = 8; o < 38; o++) order.push_back(o);
        for (int o = 0; o <= 1; o++) order.push_back(o);
      end else begin
        for (int o = 2; o <= 33; o++) order.push_back(o);
      end
      next_frame();
      m = model.ref_run(n);
      want = '{header(n + 2)};
      foreach (order[i]) begin
        want.push_back(burst(order[i], 0, word, 144));
        for (int j = 0; j < 16; j++)
          want.push_back(grant(order[i], 16 * order[i] + j, word + 128 + j, 1));
        word += 144;
      end
      check_map(m, want);
      check("start ONU", model.ref_start_onu(), (n == 16) ? 2 : 34);
      check("DBA_CUT", model.count.dba_cut, n - 15);
      model.ref_map_delivered(n + 2);
    end
    finish_case();
  endtask

  // Polling every 2 frames, one allocation per frame, 50 words, and aging
  // after 2 frames.
  task automatic case_poll_stale();
    ref_map m;
    bit [63:0] want[$];
    start_case("polling and staleness");
    model.ref_write_reg(12'h088, 32'h0032_0102);
    model.ref_write_reg(12'h08C, 2);
    model.ref_write_onu(1, onu_entry(2, 0, 0, 16, 2));
    model.ref_write_sla(16, sla(1, 1, 0, 6400, 1000, 0));
    model.ref_write_sla(17, sla(1, 1, 0, 6400, 1000, 0));
    bring_up();
    void'(model.ref_report(report(16, 1, 1, 500), 9, 10));
    m = model.ref_run(9);
    want = '{header(11), burst(1, 0, 0, 278), grant(1, 16, 128, 150)};
    check_map(m, want);
    check("estimate 16", model.est[16], 350);
    check("records left", model.recs, 511);
    model.ref_map_delivered(11);

    next_frame();
    m = model.ref_run(10);
    want = '{header(12), burst(1, 0, 0, 278), grant(1, 16, 128, 100), grant(1, 17, 228, 50)};
    check_map(m, want);
    model.ref_map_delivered(12);

    next_frame();
    m = model.ref_run(11);
    want = '{header(13), burst(1, 0, 0, 228), grant(1, 16, 128, 100)};
    check_map(m, want);
    check("STALE before aging", model.count.stale, 0);
    model.ref_map_delivered(13);

    next_frame();
    m = model.ref_run(12);
    want = '{header(14), burst(1, 0, 0, 178), grant(1, 17, 128, 50)};
    check_map(m, want);
    check("STALE", model.count.stale, 1);
    check("estimate 16", model.est[16], 0);
    model.ref_map_delivered(14);
    finish_case();
  endtask

  // Pass 1 fills the frame, so the waiting overhead alone makes every
  // classified allocation open with a zero share. Carried credits are cut in
  // every pass, and the earliest ONU in sweep order sets the next start even
  // though its cut came last.
  task automatic case_all_open();
    ref_map m;
    bit [63:0] want[$];
    start_case("all open with no capacity");
    model.ref_write_onu(1, onu_entry(2, 0, 0, 16, 2));
    model.ref_write_onu(2, onu_entry(2, 0, 0, 32, 2));
    model.ref_write_sla(16, sla(1, 1, 99872 * 64, 0, 100000, 0));
    model.ref_write_sla(17, sla(1, 1, 0, 0, 1000, 1));
    model.ref_write_sla(32, sla(1, 2, 0, 0, 1000, 10));
    model.ref_write_sla(33, sla(1, 2, 640, 6400, 1000, 0));
    bring_up();
    void'(model.ref_report(report(17, 1, 1, 500), 9, 10));
    void'(model.ref_report(report(32, 2, 1, 5000), 9, 11));
    void'(model.ref_report(report(33, 2, 1, 5000), 9, 12));
    model.deficit[17] = 512;
    model.deficit[32] = 2560;
    model.assured_credit[33] = 6000;
    m = model.ref_run(9);
    want = '{header(11), burst(1, 0, 0, 100000), grant(1, 16, 128, 99872)};
    check_map(m, want);
    check("share", model.ref_share(), 0);
    check("deficit 17", model.deficit[17], 512);
    check("deficit 32", model.deficit[32], 2560);
    check("assured credit 33", model.assured_credit[33], 6400);
    check("estimate 33", model.est[33], 5000);
    check("start ONU", model.ref_start_onu(), 1);
    check("DBA_CUT", model.count.dba_cut, 1);
    finish_case();
  endtask

  // Pass 2 leaves less capacity than the limited room and the overhead
  // together, though more than the room alone, so every classified allocation
  // shares the rest by weight.
  task automatic case_all_open_limited();
    ref_map m;
    bit [63:0] want[$];
    start_case("all open with a limited allocation");
    model.ref_write_onu(1, onu_entry(2, 0, 0, 16, 1));
    model.ref_write_onu(2, onu_entry(2, 0, 0, 32, 1));
    model.ref_write_onu(3, onu_entry(2, 0, 0, 48, 1));
    model.ref_write_sla(16, sla(1, 1, 80000 * 64, 15000 * 64, 100000, 0));
    model.ref_write_sla(32, sla(1, 2, 0, 0, 100000, 1));
    model.ref_write_sla(48, sla(1, 3, 0, 0, 100000, 1));
    bring_up();
    void'(model.ref_report(report(32, 2, 1, 30000), 9, 10));
    void'(model.ref_report(report(48, 3, 1, 1000000), 9, 11));
    m = model.ref_run(9);
    want = '{header(11), burst(1, 0, 0, 80128), grant(1, 16, 128, 80000),
             burst(2, 0, 80128, 9936), grant(2, 32, 80256, 9808),
             burst(3, 0, 90064, 9936), grant(3, 48, 90192, 9808)};
    check_map(m, want);
    check("share", model.ref_share(), 64'd2571108352);
    check("estimate 32", model.est[32], 20192);
    model.ref_map_delivered(11);

    next_frame();
    void'(model.ref_report(report(16, 1, 2, 175000), 10, 10));
    void'(model.ref_report(report(32, 2, 2, 14508), 10, 11));
    check("estimate 16", model.est[16], 95000);
    check("estimate 32", model.est[32], 4700);
    m = model.ref_run(10);
    want = '{header(12), burst(2, 0, 0, 2436), grant(2, 32, 128, 2308),
             burst(3, 0, 2436, 2436), grant(3, 48, 2564, 2308),
             burst(1, 0, 4872, 95128), grant(1, 16, 5000, 95000)};
    check_map(m, want);
    check("share", model.ref_share(), 64'd605028352);
    check("estimate 32", model.est[32], 2392);
    check("estimate 48", model.est[48], 987884);
    check("start ONU", model.ref_start_onu(), 3);
    finish_case();
  endtask

  // Reports from the cutoff on wait for the run, so the first one below misses
  // this map and the second is reduced by the grant just planned.
  task automatic case_cutoff();
    ref_map m;
    bit [63:0] want[$];
    start_case("report at the cutoff");
    model.ref_write_onu(1, onu_entry(2, 0, 0, 16, 1));
    model.ref_write_sla(16, sla(1, 1, 0, 100 * 64, 1000, 0));
    bring_up();
    check("before cutoff", model.ref_report(report(16, 1, 1, 300), 9, 49999), REF_RPT_OK);
    check("at cutoff", model.ref_report(report(16, 1, 1, 900), 9, 50000), REF_RPT_OK);
    check("held, not yet applied", model.est[16], 300);
    m = model.ref_run(9);
    want = '{header(11), burst(1, 0, 0, 228), grant(1, 16, 128, 100)};
    check_map(m, want);
    check("estimate after the held report", model.est[16], 800);
    model.ref_map_delivered(11);

    // history tags 3, 4 and 5; a report with tag 3 counts only 4 and 5
    next_frame();
    m = model.ref_run(10);
    model.ref_map_delivered(12);
    next_frame();
    m = model.ref_run(11);
    check("estimate after two runs", model.est[16], 600);
    check("report tag 3", model.ref_report(report(16, 1, 3, 1000), 11, 55000), REF_RPT_OK);
    check("estimate after tag 3", model.est[16], 800);
    finish_case();
  endtask

  function automatic void expect_check(string what, int reason, int index);
    int seen_reason, seen_index;
    model.ref_check(seen_reason, seen_index);
    check({what, " reason"}, seen_reason, reason);
    check({what, " index"}, seen_index, index);
  endfunction

  // Each rule is broken and then mended in the order of the check.
  task automatic case_commit_check();
    start_case("commit check");
    model.ref_write_reg(12'h088, 32'h0010_1008);
    expect_check("reset tables", 0, 0);
    model.ref_write_onu(5, onu_entry(3, 0, 0, 100, 1));
    expect_check("MODE", 10, 5);
    model.ref_write_onu(5, 0);
    model.ref_write_onu(1, onu_entry(2, 0, 0, 0, 4));
    model.ref_write_onu(2, onu_entry(2, 0, 0, 3, 2));
    // the lowest ONU of an overlapping pair
    expect_check("ALLOC_RANGE overlap", 1, 1);
    model.ref_write_onu(2, onu_entry(2, 0, 0, 1020, 5));
    expect_check("ALLOC_RANGE end", 1, 2);
    model.ref_write_onu(2, onu_entry(2, 0, 0, 4, 2));
    model.ref_write_sla(5, sla(1, 1, 640, 320, 14, 0));
    expect_check("ALLOC_ONU", 2, 5);
    model.ref_write_sla(5, sla(1, 2, 640, 320, 14, 0));
    expect_check("RATE", 3, 5);
    model.ref_write_sla(5, sla(1, 2, 640, 320, 15, 0));
    expect_check("rate at its limit", 0, 0);
    model.ref_set_profile(2, {8'd208, 8'd32, 8'd64, 8'd32}, {16'd40, 8'd8});
    expect_check("PROFILE lead spread", 6, 2);
    model.ref_set_profile(2, {8'd207, 8'd32, 8'd64, 8'd32}, {16'd40, 8'd8});
    expect_check("spread at its limit", 0, 0);
    model.ref_set_profile(2, {8'd80, 8'd32, 8'd64, 8'd32}, {16'd40, 8'd8});
    model.ref_set_profile(3, {8'd80, 8'd1, 8'd1, 8'd1}, {16'd40, 8'd8});
    expect_check("PROFILE overhead", 6, 3);
    model.ref_set_profile(1, {8'd208, 8'd32, 8'd64, 8'd32}, {16'd40, 8'd8});
    expect_check("PROFILE overhead ahead of a lower spread", 6, 3);
    model.ref_set_profile(3, {8'd80, 8'd32, 8'd64, 8'd32}, {16'd40, 8'd8});
    model.ref_set_profile(1, {8'd80, 8'd32, 8'd64, 8'd32}, {16'd168, 8'd8});
    // the larger CLOSE_LAG is named, as for the leads
    expect_check("PROFILE CLOSE_LAG spread", 6, 1);
    model.ref_set_profile(1, {8'd80, 8'd32, 8'd64, 8'd32}, {16'd40, 8'd8});
    model.ref_write_reg(12'h218, {1'b1, 14'd0, 17'd99000});
    model.ref_write_reg(12'h21C, {2'd0, 10'd5, 3'd0, 17'd900});
    expect_check("PIN_FRAME", 5, 3);
    model.ref_write_reg(12'h218, {1'b1, 14'd0, 17'd98900});
    model.ref_write_reg(12'h208, {1'b1, 14'd0, 17'd99800});
    model.ref_write_reg(12'h20C, {2'd0, 10'd5, 3'd0, 17'd0});
    // slot 1 comes after slot 3 in OFFSET order
    expect_check("PIN_OVERLAP", 4, 1);
    model.ref_write_reg(12'h208, 0);
    model.ref_write_reg(12'h084, 55999);
    expect_check("TIMELINE run", 7, 0);
    model.ref_write_reg(12'h084, 60000);
    model.ref_write_reg(12'h094, 1000);
    model.ref_write_reg(12'h098, 279);
    expect_check("TIMELINE short lead", 7, 0);
    model.ref_write_reg(12'h098, 10000);
    model.ref_write_reg(12'h094, 100000);
    expect_check("TIMELINE long lead", 7, 0);
    model.ref_write_reg(12'h098, 9999);
    expect_check("lead at its limit", 0, 0);
    model.ref_write_reg(12'h084, 59999);
    model.ref_write_reg(12'h098, 10000);
    expect_check("lead at its limit, odd deadline", 0, 0);
    model.ref_write_reg(12'h098, 10001);
    expect_check("TIMELINE, odd deadline", 7, 0);
    model.ref_write_reg(12'h098, 2000);
    model.ref_write_reg(12'h094, 10000);
    // a swap frame's run starts at frame cycle 2,048 at the earliest
    model.ref_write_reg(12'h080, 0);
    model.ref_write_reg(12'h084, 8047);
    expect_check("TIMELINE from the swap hold", 7, 0);
    model.ref_write_reg(12'h084, 8048);
    expect_check("span at its limit from the swap hold", 0, 0);
    model.ref_write_reg(12'h080, 3000);
    model.ref_write_reg(12'h084, 8999);
    expect_check("TIMELINE from CUTOFF above the hold", 7, 0);
    model.ref_write_reg(12'h084, 9000);
    expect_check("span at its limit from CUTOFF", 0, 0);
    model.ref_write_reg(12'h080, 50000);
    model.ref_write_reg(12'h084, 60000);

    // 15 + 128 + 1,028 + 256 + 2,304 words before QW_ALLOW
    model.ref_write_reg(12'h090, 96269);
    expect_check("admission at its limit", 0, 0);
    model.ref_write_reg(12'h090, 96270);
    expect_check("ADMISSION", 8, 0);
    model.ref_write_reg(12'h090, 0);

    // 256 entries of 1/64 word, 3 for the pinned slot and 255 polls
    for (int o = 16; o < 32; o++) begin
      model.ref_write_onu(o, onu_entry(2, 0, 0, 16 * o, 16));
      for (int a = 16 * o; a < 16 * o + 16; a++) model.ref_write_sla(a, sla(1, o, 1, 0, 1, 0));
    end
    model.ref_write_sla(5, 0);
    model.ref_write_reg(12'h21C, {2'd0, 10'd256, 3'd0, 17'd900});
    model.ref_write_reg(12'h088, 32'h0010_FF08);
    expect_check("RECORDS", 9, 0);
    model.ref_write_reg(12'h088, 32'h0010_FE08);
    expect_check("RECORDS by one", 9, 0);
    model.ref_write_reg(12'h088, 32'h0010_FD08);
    expect_check("records at their limit", 0, 0);

    // ONU 40 in MODE 1 at EQD_MAX 1,600,000 (EW 50,000) and profile 0 (B 136)
    model.ref_write_onu(40, onu_entry(1, 0, 0, 900, 1));
    expect_check("RANGE_FIT with QW_ALLOW 0", 11, 40);
    model.ref_write_reg(12'h09C, 3200);
    model.ref_write_reg(12'h0A0, 200);
    model.ref_write_reg(12'h090, 235);
    expect_check("RANGE_FIT grant across the frame end", 11, 40);
    model.ref_write_reg(12'h090, 236);
    expect_check("two parts, grant at the frame end", 0, 0);
    model.ref_write_reg(12'h090, 217);
    expect_check("RANGE_FIT over twice QW_ALLOW", 11, 40);
    model.ref_write_reg(12'h090, 0);
    model.ref_write_onu(40, 0);

    model.ref_write_reg(12'h088, 32'h0010_FF08);
    model.ref_write_reg(12'h010, 1);
    check("refused commit pending", model.ref_commit_pending(), 0);
    check("REFUSE.REASON", model.refuse_reason, 9);
    model.ref_write_reg(12'h088, 32'h0010_FD08);
    model.ref_write_reg(12'h010, 1);
    check("passed commit pending", model.ref_commit_pending(), 1);
    check("refusals", model.count.refused, 1);
    finish_case();
  endtask

  // A ranging window for ONU 5 at EQD_MAX = 320,000 bits, its answer 100,000 bits early,
  // then one late delimiter that makes a drift correction, a missing burst and an
  // unmatched delimiter.
  task automatic case_ranging();
    ref_map m;
    bit [63:0] want[$];
    longint c;
    bit lane;
    start_case("ranging window and drift correction");
    model.ref_write_reg(12'h09C, 320000);
    model.ref_write_reg(12'h090, 12000);
    model.ref_write_onu(5, onu_entry(1, 0, 0, 0, 1));
    model.ref_write_sla(0, sla(1, 5, 640, 0, 100, 0));
    model.ref_write_reg(12'h0B8, 32'h0000_0010);
    model.ref_commit();
    first_frame();
    check("ONU 5 unranged after the swap", model.ref_onu_ctx(5) >> 24 & 7, 1);

    // L = 10,000 + 136 words, so W = 89,864 and G = 99,864
    m = model.ref_run(8);
    want = '{header(10), {4'h5, 8'd5, 18'd0, 17'd99864, 17'd136}};
    check_map(m, want);
    check_strobe(m, 0, STB_RESET, 89880, 1000 + 133333 + 59920, 0);
    check_strobe(m, 1, STB_OPEN, 89952, 1000 + 133333 + 59968, 0);
    check_strobe(m, 2, STB_CLOSE, 100000, 1000 + 133333 + 66667, 0);
    check("quiet words of frame 10", model.ref_quiet_words(10), 10136);
    model.ref_map_delivered(10);
    next_frame();
    m = model.ref_run(9);
    want = '{header(11)};
    check_map(m, want);
    model.ref_map_delivered(11);
    next_frame();
    m = model.ref_run(10);
    model.ref_map_delivered(12);

    // delimiter at 32 x 99,960 - 100,000 bits, word 96,835 bit 0
    model.ref_word_cycle(10, 96835, c, lane);
    model.ref_measure(96835, 0, c + 10);
    check("window delimiter not unmatched", model.n_unmatched, 0);
    model.ref_word_cycle(10, 99999, c, lane);
    model.ref_tick(c + 511);
    check("no result before 512 cycles", model.ref_onu_ctx(5) >> 24 & 7, 1);
    next_frame();
    model.ref_tick(c + 512);
    check("ONU 5 context after ranging", model.ref_onu_ctx(5), {37'd0, 3'd2, 2'd0, 22'd100000});
    m = model.ref_run(11);
    want = '{header(13), eqd(5, 100000)};
    check_map(m, want);
    model.ref_map_delivered(13);
    check("ONU 5 in service", model.ref_onu_ctx(5) >> 24 & 7, 3);

    next_frame();
    m = model.ref_run(12);
    want = '{header(14), burst(5, 0, 0, 138), grant(5, 0, 128, 10)};
    check_map(m, want);
    model.ref_map_delivered(14);
    next_frame();
    m = model.ref_run(13);
    model.ref_map_delivered(15);
    next_frame();

    // D = 96 in frame 14: 40 bits late with one sample a block and T = 16
    model.ref_word_cycle(14, 97, c, lane);
    model.ref_measure(97, 8, c + 3);
    model.ref_word_cycle(14, 50000, c, lane);
    model.ref_measure(50000, 0, c + 3);
    check("unmatched delimiter", model.n_unmatched, 1);
    check("ONU 5 EqD after the correction", model.ref_onu_ctx(5) & 32'h803F_FFFF, 32'h8000_0000 | 99960);
    m = model.ref_run(14);
    want = '{header(16), eqd(5, 99960), burst(5, 0, 0, 138), grant(5, 0, 128, 10)};
    check_map(m, want);
    model.ref_map_delivered(16);

    // the burst of frame 15 goes missing once a lane-0 word lies after C + 384 = 520
    next_frame();
    model.ref_word_cycle(15, 520, c, lane);
    model.ref_tick(c);
    check("not missing at C + 384", model.n_missing, 0);
    model.ref_tick(c + 2);
    check("missing burst", model.n_missing, 1);
    check("missing run", model.ref_onu_ctx(5) >> 48 & 255, 1);
    m = model.ref_run(15);
    model.ref_map_delivered(17);
    next_frame();
    check("hold ends with frame 16", model.ref_onu_ctx(5) >> 31 & 1, 0);
    finish_case();
  endtask

  // EW 100, RESP_TIME 24 and B 136 give L 260 in two parts of up to 160 words. The grant at
  // 99,940 would cross the frame end, so the window opens at 99,900 and its grant is word 0
  // of frame 11. ONU 5 needs 1,600 bits, so its delimiter is at word 70 of frame 11.
  task automatic case_ranging_frame_end();
    ref_map m;
    bit [63:0] want[$];
    longint c;
    bit lane;
    start_case("ranging window past the frame end");
    model.ref_write_reg(12'h09C, 3200);
    model.ref_write_reg(12'h0A0, 24);
    model.ref_write_reg(12'h090, 160);
    model.ref_write_onu(5, onu_entry(1, 0, 0, 0, 1));
    model.ref_write_sla(0, sla(1, 5, 640, 0, 100, 0));
    model.ref_commit();
    first_frame();

    m = model.ref_run(8);
    want = '{header(10)};
    check_map(m, want);
    model.ref_word_cycle(10, 99916, c, lane);
    check_strobe(m, 0, STB_RESET, 99916, c, lane);
    model.ref_word_cycle(10, 99988, c, lane);
    check_strobe(m, 1, STB_OPEN, 99988, c, lane);
    check("strobes of map 10", m.strobes.size(), 2);
    check("quiet words of frame 10", model.ref_quiet_words(10), 100);
    model.ref_map_delivered(10);
    next_frame();
    m = model.ref_run(9);
    want = '{header(11), {4'h5, 8'd5, 18'd0, 17'd0, 17'd136}};
    check_map(m, want);
    model.ref_word_cycle(11, 160, c, lane);
    check_strobe(m, 0, STB_CLOSE, 160, c, lane);
    check("quiet words of frame 11", model.ref_quiet_words(11), 160);
    model.ref_map_delivered(11);
    next_frame();
    m = model.ref_run(10);
    want = '{header(12)};
    check_map(m, want);
    model.ref_map_delivered(12);
    next_frame();

    model.ref_word_cycle(11, 70, c, lane);
    model.ref_measure(70, 0, c + 10);
    check("window delimiter not unmatched", model.n_unmatched, 0);
    model.ref_word_cycle(11, 159, c, lane);
    model.ref_tick(c + 512);
    check("ONU 5 context after ranging", model.ref_onu_ctx(5), {37'd0, 3'd2, 2'd0, 22'd1600});
    m = model.ref_run(11);
    want = '{header(13), eqd(5, 1600)};
    check_map(m, want);
    finish_case();
  endtask

  // SWAPS AND THE ROGUE RULE
  // Allocations with 100 assured words a frame and a large backlog from frame 9, run up to
  // frame 15, whose commit for the swap at frame 16 the caller writes.
  function automatic void swap_lead_in(int allocs[$], int owner[$]);
    ref_map m;
    foreach (allocs[i]) model.ref_write_sla(allocs[i], sla(1, owner[i], 0, 100 * 64, 1000, 0));
    bring_up();
    foreach (allocs[i]) void'(model.ref_report(report(allocs[i], owner[i], 1, 100000), 9, 1000));
    for (int n = 9; n < 16; n++) begin
      m = model.ref_run(n);
      model.ref_map_delivered(n + 2);
      if (n < 15) next_frame();
    end
  endfunction

  // Allocation 17 moves from ONU 1 to ONU 2 and both blocks change, while ONU 3 keeps its
  // block. The swap drops the history of 16, 17 and 32 and keeps that of 48. Every allocation
  // gets 100 assured words a frame.
  task automatic case_swap_history();
    ref_map m;
    int allocs[$] = '{16, 17, 32, 48};
    int owner[$] = '{1, 1, 2, 3};
    start_case("history across a swap");
    model.ref_write_onu(1, onu_entry(2, 0, 0, 16, 2));
    model.ref_write_onu(2, onu_entry(2, 0, 0, 32, 1));
    model.ref_write_onu(3, onu_entry(2, 0, 0, 48, 1));
    swap_lead_in(allocs, owner);
    model.ref_write_onu(1, onu_entry(2, 0, 0, 16, 1));
    model.ref_write_onu(2, onu_entry(2, 0, 0, 17, 16));
    model.ref_write_sla(17, sla(1, 2, 0, 100 * 64, 1000, 0));
    model.ref_commit();
    next_frame();

    // swap frame 16: a report of frame 15 would count the grants planned for 16 and 17
    check("report 16", model.ref_report(report(16, 1, 7, 1000), 16, 1000), REF_RPT_OK);
    check("report 17", model.ref_report(report(17, 2, 7, 1000), 16, 1001), REF_RPT_OK);
    check("report 32", model.ref_report(report(32, 2, 7, 1000), 16, 1002), REF_RPT_OK);
    check("report 48", model.ref_report(report(48, 3, 7, 1000), 16, 1003), REF_RPT_OK);
    check("estimate 16, block changed", model.est[16], 1000);
    check("estimate 17, moved", model.est[17], 1000);
    check("estimate 32, block changed", model.est[32], 1000);
    check("estimate 48, block kept", model.est[48], 800);
    m = model.ref_run(16);
    model.ref_map_delivered(18);

    // the entries of the swap frame's run count again
    next_frame();
    check("report 17 after the run", model.ref_report(report(17, 2, 0, 1000), 17, 1000), REF_RPT_OK);
    check("estimate 17 less frame 18", model.est[17], 900);
    check("report 48 after the run", model.ref_report(report(48, 3, 0, 1000), 17, 1001), REF_RPT_OK);
    check("estimate 48 less frames 17 and 18", model.est[48], 800);
    finish_case();
  endtask

  // A realign in the run of frame 14 keeps the cutoff of frame 15, and a second one enters
  // frame 16 with a commit waiting before that run ends. The kept run of frame 15 must plan
  // from the tables and the grant-enable vector of its own cutoff, and the cutoff of frame 16,
  // kept in turn, from those of the swap. The new PRESET of ONU 3 waits for map 18, because
  // the discarded run of frame 15 opens no map.
  task automatic case_kept_swap();
    ref_map m;
    longint s1;
    longint s2;
    start_case("kept cutoff across a swap");
    model.ref_write_reg(12'h080, 1);
    model.ref_write_onu(1, onu_entry(2, 0, 0, 0, 1));
    model.ref_write_onu(2, onu_entry(2, 0, 0, 1, 1));
    model.ref_write_onu(3, onu_entry(2, 0, 0, 2, 0));
    model.ref_write_sla(0, sla(1, 1, 0, 64 * 1000, 1000, 0));
    model.ref_write_sla(1, sla(1, 2, 0, 64 * 300, 1000, 0));
    bring_up();
    model.run_min = 2000;
    model.run_max = 3000;
    void'(model.ref_report(report(0, 1, 1, 100000), 9, 1000));
    void'(model.ref_report(report(1, 2, 1, 100000), 9, 1001));
    for (int n = 9; n < 14; n++) begin
      m = model.ref_run(n);
      model.ref_map_delivered(n + 2);
      next_frame();
    end

    // new ASSURED for allocation 0 and ONU 2 out of service from frame 16
    model.ref_write_sla(0, sla(1, 1, 0, 64 * 100, 1000, 0));
    model.ref_write_onu(2, onu_entry(0, 0, 0, 1, 1));
    model.ref_write_onu(3, onu_entry(2, 777, 0, 2, 0));
    model.ref_commit();
    model.ref_cutoff_at(14, cycle0 + 1);
    check("map 16 planned", model.maps.size(), 1);

    s1 = cycle0 + 400;
    model.ref_slip();
    model.ref_frame_start(15, s1, 0);
    model.ref_cutoff_at(15, s1 + 1);
    check("cutoff of frame 15 kept", model.kept, 1);

    s2 = cycle0 + 2500;
    model.ref_slip();
    model.ref_frame_start(16, s2, 0);
    check("swap at frame 16", model.count.swaps, 2);
    model.ref_cutoff_at(16, s2 + REF_SWAP_HOLD);
    check("cutoff of frame 16 kept", model.kept_frame, 16);
    check("grant of allocation 0 in frame 17, ASSURED of its cutoff", model.hist_grant[0][17 % 3], 1000);
    check("grant of allocation 1 in frame 17, ONU 2 enabled at its cutoff", model.hist_grant[1][17 % 3], 300);
    check("ONU 2 not enabled at the cutoff of frame 16", model.kept_enable[2], 0);
    check("ASSURED of allocation 0 active after the kept run", model.sla_active[0][54:32], 64 * 100);
    check("update of ONU 3 still queued", model.eqd_queue.size(), 1);

    model.ref_map_header(18);
    check("map 18 planned", model.maps.size(), 1);
    m = model.maps[0];
    check("grant of allocation 0 in map 18", map_words(m, 0, 0), 100);
    check("no grant of allocation 1 in map 18", map_words(m, 1, 0), 0);
    check("update of ONU 3 in map 18", m.beats[1], eqd(3, 777));
    model.ref_map_delivered(18);
    finish_case();
  endtask

  // A swap keeps the history of an allocation with a new ASSURED and of one whose ONU changes
  // only its profile, and drops it for one whose ONU moves FIRST with the same COUNT and for
  // one disabled. Every allocation gets 100 assured words a frame before the swap.
  task automatic case_swap_keep();
    ref_map m;
    int allocs[$] = '{16, 17, 32, 48, 49};
    int owner[$] = '{1, 1, 2, 3, 3};
    start_case("history kept across a swap");
    model.ref_write_onu(1, onu_entry(2, 0, 0, 16, 2));
    model.ref_write_onu(2, onu_entry(2, 0, 0, 32, 1));
    model.ref_write_onu(3, onu_entry(2, 0, 0, 48, 2));
    swap_lead_in(allocs, owner);
    model.ref_write_sla(17, sla(1, 1, 0, 50 * 64, 1000, 0));
    model.ref_write_onu(2, onu_entry(2, 0, 1, 32, 1));
    model.ref_write_onu(3, onu_entry(2, 0, 0, 47, 2));
    model.ref_write_sla(47, sla(1, 3, 0, 100 * 64, 1000, 0));
    model.ref_write_sla(49, sla(0, 3, 0, 100 * 64, 1000, 0));
    model.ref_commit();
    next_frame();

    // swap frame 16, reports of frame 15 against the grants planned for 16 and 17
    check("report 16", model.ref_report(report(16, 1, 7, 1000), 16, 1000), REF_RPT_OK);
    check("report 17", model.ref_report(report(17, 1, 7, 1000), 16, 1001), REF_RPT_OK);
    check("report 32", model.ref_report(report(32, 2, 7, 1000), 16, 1002), REF_RPT_OK);
    check("report 48", model.ref_report(report(48, 3, 7, 1000), 16, 1003), REF_RPT_OK);
    check("report 49", model.ref_report(report(49, 3, 7, 1000), 16, 1004), REF_DROP_DISABLED);
    check("estimate 16, nothing changed", model.est[16], 800);
    check("estimate 17, new ASSURED", model.est[17], 800);
    check("estimate 32, new profile", model.est[32], 800);
    check("estimate 48, FIRST moved", model.est[48], 1000);
    m = model.ref_run(16);
    model.ref_map_delivered(18);

    // frame 17 kept from before the swap, frame 18 planned after it
    next_frame();
    check("grant of 17 in frame 18", model.hist_grant[17][18 % 3], 50);
    check("report 16 after the run", model.ref_report(report(16, 1, 0, 1000), 17, 1000), REF_RPT_OK);
    check("estimate 16 less frames 17 and 18", model.est[16], 800);
    check("report 17 after the run", model.ref_report(report(17, 1, 0, 1000), 17, 1001), REF_RPT_OK);
    check("estimate 17 less frames 17 and 18", model.est[17], 850);
    check("report 48 after the run", model.ref_report(report(48, 3, 0, 1000), 17, 1002), REF_RPT_OK);
    check("estimate 48 less frame 18", model.est[48], 900);
    finish_case();
  endtask

  // Energy in word w of frame 8, in the lane and cycle that hold it.
  function automatic void energy_word(int w);
    int k = (w % 3 == 2) ? (2 * w - 1) / 3 : 2 * (w - w % 3) / 3;
    model.ref_energy((w % 3 == 1) ? 2'b10 : 2'b01, cycle0 + k);
  endfunction

  // R at word 3,000 and L at 3,500 with DRIFT_WINDOW 200 bits, so the margin is 7 words.
  task automatic case_rogue_margin();
    ref_expected_t x;
    start_case("rogue margin at both ends");
    model.ref_write_reg(12'h0B4, 200);
    first_frame();
    x.window = 0;
    x.onu = 1;
    x.r = model.word_pos(8, 3000);
    x.o = model.word_pos(8, 3042);
    x.c = model.word_pos(8, 3090);
    x.d = model.word_pos(8, 3050);
    x.l = model.word_pos(8, 3500);
    x.miss_cycle = cycle0 + 3000;
    x.taken = 1;
    x.decided = 0;
    model.mon_exp.push_back(x);
    energy_word(2993);
    energy_word(3507);
    check("words inside the margins", model.n_rogue, 0);
    energy_word(2992);
    check("word before the start margin", model.n_rogue, 1);
    energy_word(3508);
    check("word after the end margin", model.n_rogue, 2);
    energy_word(2994);
    check("two-word cycle, lane 1", model.n_rogue, 2);
    finish_case();
  endtask

  // TABLE WINDOW
  function automatic void stage(bit [127:0] entry);
    for (int w = 0; w < 4; w++) model.ref_write_reg(12'h310 + 12'(4 * w), entry[32*w+:32]);
  endfunction

  // A read command loads the staging registers, an ONU read clears DATA2 and DATA3, and a
  // write command with nothing staged after a read stores the entry read.
  task automatic case_table_window();
    bit [127:0] first = sla(1, 7, 640, 1280, 40, 3);
    bit [63:0] unit = onu_entry(2, 1234, 1, 16, 4);
    start_case("table window read commands");
    stage(first);
    model.ref_write_reg(12'h300, 32'h8000_0005);
    stage({4{32'hDEAD_BEEF}});
    model.ref_write_reg(12'h300, 32'h0000_0005);
    check("DATA0 after an SLA read", model.staging[0], first[31:0]);
    check("DATA3 after an SLA read", model.staging[3], first[127:96]);
    model.ref_write_reg(12'h300, 32'h8000_0009);
    check("SLA entry 9 bits 63:0 written from the read", model.sla_shadow[9][63:0], first[63:0]);
    check("SLA entry 9 bits 127:64 written from the read", model.sla_shadow[9][127:64], first[127:64]);
    stage({64'd0, unit});
    model.ref_write_reg(12'h300, 32'h8001_0003);
    stage({4{32'hDEAD_BEEF}});
    model.ref_write_reg(12'h300, 32'h0001_0003);
    check("DATA1 after an ONU read", model.staging[1], unit[63:32]);
    check("DATA2 after an ONU read", model.staging[2], 0);
    check("DATA3 after an ONU read", model.staging[3], 0);
    stage({4{32'hDEAD_BEEF}});
    model.ref_write_reg(12'h300, 32'h0001_0100);
    check("DATA0 after an ONU read out of range", model.staging[0], 32'hDEAD_BEEF);
    model.ref_write_reg(12'h300, 32'h0005_0003);
    check("DATA1 after an ONU context read", model.staging[1], 0);
    check("DATA2 after an ONU context read", model.staging[2], 0);
    finish_case();
  endtask

  initial begin
    case_crc();
    case_fixed();
    case_assured();
    case_share(0);
    case_share(1);
    case_records();
    case_poll_stale();
    case_all_open();
    case_all_open_limited();
    case_cutoff();
    case_commit_check();
    case_pinned();
    case_kept_cutoff();
    case_ranging();
    case_ranging_frame_end();
    case_swap_history();
    case_swap_keep();
    case_kept_swap();
    case_rogue_margin();
    case_table_window();
    $display("%0d checks", checks);
    if (failures == 0) begin
      $display("PASS test_model");
      $finish;
    end else begin
      $display("FAIL test_model: %0d checks failed, first in %s", failures, failed_case);
      $fatal(1);
    end
  end

endmodule
