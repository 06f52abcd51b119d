  // rst alone with notices stored for the next 16 frames and a beat on the port when it
  // rises. A beat waits on the port from the first cycle after rst falls. Nothing stored
  // before the reset may come back once the same slots are committed again.
  task automatic test_notice_reset();
    int ready;
    int n;
    int id;
    longint rst_fall;
    longint first_access;
    bit [31:0] value;
    bit [1:0] resp;
    bit ok;
    longint pinned_before;

    start_up();
    notice_population(ready);
    wait_frame(ready);

    // every slot of the next 16 frames holds demand
    n = tb_frame;
    for (int d = 0; d < 16; d++)
      for (int s = 0; s < 5; s++) void'(notice_at(n, 1000 + 8 * d + s, act_alloc[s], n + 2 + d, 100 + d));
    wait_frame_cycle(n, 2000);
    ntc.full_load = 1'b0;
    ntc_gen_last = n + 17;
    ntc.full_load = 1'b1;
    wait_cycles(500);

    // rst with a beat on the port
    rst <= 1'b1;
    @(posedge clk);
    sink.clear();
    brx.clear();
    pop.clear();
    rpt.clear();
    ntc.clear();
    tb_running = 1'b0;
    tb_frame = 0;
    repeat (300) @(posedge clk);
    rst_fall = cycle + 1;
    id = ntc.push(notice_beat(1, 12, 33), rst_fall);
    rst <= 1'b0;
    axil.read(REG_STATUS, value, resp, ok);
    first_access = axil.addr_accept_cycle;
    mirror_reset();
    pins_clear();
    if (!ok) abort_test("read waiting at rst fall got no response");
    notice_wait(id);
    note($sformatf("beat offered from the first cycle after rst accepted %0d cycles after rst fell, first register access %0d cycles after",
                   ntc.accept_cycle[id] - rst_fall, first_access - rst_fall));
    if (ntc.accept_cycle[id] < first_access - 24)
      fail($sformatf("notice accepted %0d cycles before the AXI slave accepted again", first_access - ntc.accept_cycle[id]));
    if (ntc.accept_cycle[id] - rst_fall > 1024 + 200)
      fail($sformatf("notice port closed %0d cycles after rst fell", ntc.accept_cycle[id] - rst_fall));
    timebase_start();

    // counts start again from the one beat, which finds no slot in the empty tables
    notice_counter_expect(0, 1, "NTC_ACCEPTED after rst");
    notice_counter_expect(3, 1, "NTC_NO_SLOT after rst");
    counter_expect(CNT_NOTICE_MISS, 1, "NOTICE_MISS after rst");

    // the same slots again, and no pinned grant from before the reset
    pinned_before = ntc_pinned_grants;
    notice_population(ready);
    ntc_tally_on = 1'b1;
    wait_frame(36);
    if (ntc_pinned_grants != pinned_before)
      fail($sformatf("%0d pinned grants after rst without a notice", ntc_pinned_grants - pinned_before));
    notice_counters_check();
  endtask
