  // s_axil_aresetn alone in mid-traffic: scheduling carries on, registers keep their values,
  // and an access waiting from the first cycle after the reset gets its own answer.
  task automatic test_reset_axi();
    int ready;
    bit [31:0] value;
    bit [1:0] resp;
    bit ok;
    bit [127:0] entry;
    int maps_before;

    start_up();
    global_write(REG_STALE, 40);
    population(8, 2, 300, 16, 1'b1, ready);
    wait_frame(ready + 3);
    counters_clear();
    wait_frame_cycle(tb_frame + 1, 30000);
    maps_before = sink.maps_seen;

    @(posedge aclk);
    aresetn <= 1'b0;
    repeat (40) @(posedge aclk);
    aresetn <= 1'b1;
    axil.read(REG_ID, value, resp, ok);
    if (!ok) fail("read at AXI reset release got no response");
    else if (resp != RESP_OKAY || value != 32'h504B_4442)
      fail($sformatf("read of ID at AXI reset release answered %0d with 0x%08h", resp, value));

    reg_expect(REG_STALE, 40, 32'hFFFF_FFFF, "STALE_FRAMES after AXI reset");
    table_read(TBL_SLA_ACT, 3, entry);
    if (entry != sla_pack(sh_sla[3])) fail($sformatf("SLA active entry 3 after AXI reset 0x%032h", entry));
    reg_read(REG_STATUS, value);
    if (!value[0] || !value[1]) fail($sformatf("STATUS 0x%08h after AXI reset, expected LOCKED and READY", value));
    wait_frame(tb_frame + 3);
    if (sink.maps_seen < maps_before + 3) fail("maps stopped after the AXI reset");
    counter_expect(CNT_SLIP, 0, "SLIP");
    counter_expect(CNT_MISSING_STROBE, 0, "MISSING_STROBE");
    counter_expect(CNT_MAP_ABORT, 0, "MAP_ABORT");
    counter_expect(CNT_DEADLINE_MISS, 0, "DEADLINE_MISS");
    brx.print_summary();
  endtask
