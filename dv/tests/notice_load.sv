  // The notice port at full load: a beat offered in every cycle, to every pinned slot, with
  // targets spread over the horizon and a few beats that miss at acceptance. Pinned bursts on
  // two profiles sit among saturated DBA traffic, so DBA bursts split around them. Without
  // the notice queue the same stimulus checks the discard behaviour.
  task automatic notice_load_run(int load_frames);
    localparam int SLOTS = 32;
    localparam int SIZE = 1500;
    int sf;
    int ready;
    int first;
    int last;
    longint stalled;
    bit [31:0] value;

    start_up();
    reg_read(REG_CAPABILITY, value);
    if (value[0] != (NOTICE_EN != 0)) fail($sformatf("CAPABILITY bit 0 is %0d in a build with NOTICE_EN %0d", value[0], NOTICE_EN));

    // ONUs 0 to 15 carry DBA traffic and a pinned allocation, ONUs 16 to 31 only a pinned one
    profile_write(1, prof_make(8, 16, 8, 60, 8, 20));
    pop.place_onus(sh_teq);
    for (int o = 0; o < 16; o++) begin
      onu_write(o, '{pop.eqd_req[o], MODE_PRESET, 0, 3 * o, 3});
      for (int a = 3 * o; a < 3 * o + 2; a++) begin
        sla_set(a, 0, 64 * 300, 100000, 16, o);
        pop.saturate(a);
      end
      sla_set(3 * o + 2, 0, 0, 100000, 0, o);
    end
    for (int o = 16; o < 32; o++) begin
      onu_write(o, '{pop.eqd_req[o], MODE_PRESET, 1, 32 + o, 1});
      sla_set(32 + o, 0, 0, 100000, 0, o);
    end

    // slot 0 belongs to a saturated allocation, the offsets do not follow the slot numbers
    for (int s = 0; s < SLOTS; s++) begin
      int owner = (s == 0) ? 0 : (s < 16) ? 3 * s + 2 : 32 + s;
      pin_write(s, 200 + ((7 * s) % 32) * 3100, SIZE, owner);
    end
    commit(1'b1, 0, -1, sf);
    pins_swapped();
    ready = service_frame(sf, 32);
    wait_frame(ready);

    // full load
    first = tb_frame;
    last = first + load_frames;
    ntc_gen_last = last + 1;
    ntc_tally_on = 1'b1;
    stalled = ntc.stalled;
    note($sformatf("notices at full load from frame %0d to %0d", first, last));
    ntc.full_load = 1'b1;
    wait_frame(last);
    notice_counters_check();
    stalled = ntc.stalled - stalled;
    wait_frame(last + 2);

    // results
    $display("notices accepted %0d, in time %0d, rejected at acceptance %0d, port stalled %0d cycles",
             ntc.accepted, ntc_in_time, ntc_rejected, stalled);
    $display("pinned grants %0d carrying %0d words", ntc_pinned_grants, ntc_granted_words);
    $display("notice-to-grant misses by cause: late %0d, horizon %0d, no slot %0d, reassigned %0d, disabled %0d, expired %0d, truncated %0d, quiet window %0d",
             sb.model.ntc.miss[0], sb.model.ntc.miss[1], sb.model.ntc.miss[2], sb.model.ntc.miss[3],
             sb.model.ntc.miss[4], sb.model.ntc.miss[5], sb.model.ntc.miss[6], sb.model.ntc.miss[7]);
    if (NOTICE_EN != 0) begin
      longint late_grant = 0;
      for (int c = pk_ref_pkg::REF_NTC_REASSIGNED; c < pk_ref_pkg::REF_NTC_CAUSES; c++) late_grant += sb.model.ntc.miss[c];
      $display("misses of notices accepted in time: %0d", late_grant);
      if (late_grant != 0) fail($sformatf("%0d notices accepted in time were missed at the read-out", late_grant));
      if (ntc_pinned_grants == 0) fail("no pinned grant in any map");
      if (stalled == 0) fail("s_ntc_tready never low during the cut-off read-outs");
    end else begin
      if (stalled != 0) fail($sformatf("the discarding port held s_ntc_tready low for %0d cycles", stalled));
      if (ntc_pinned_grants != 0) fail($sformatf("%0d pinned grants in a build without the notice queue", ntc_pinned_grants));
    end
    if (ntc.accepted < longint'(load_frames - 1) * 66000) fail($sformatf("only %0d notices accepted", ntc.accepted));
    brx.print_summary();
  endtask

  task automatic test_notice_load();
    notice_load_run(12);
  endtask
