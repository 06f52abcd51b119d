  // rst alone in mid-traffic, with a register write in flight when it rises and a read
  // waiting on the port from the first cycle after it falls.
  task automatic test_reset_rst();
    int ready;
    bit [1:0] write_resp;
    bit write_ok;
    bit [31:0] value;
    bit [1:0] read_resp;
    bit read_ok;
    longint rst_fall;
    longint first_active;
    string first_port;
    bit [127:0] entry;
    int maps_before;
    int empty_before;

    start_up();
    population(8, 2, 300, 16, 1'b1, ready);
    wait_frame(ready + 3);
    wait_frame_cycle(tb_frame + 1, 20000);

    // rst rises just after a write is taken, and a read waits on the port from rst fall
    axil.ar_taken = 1'b0;
    first_active = -1;
    fork
      axil.write(REG_STALE, 32'h33, 4'hF, write_resp, write_ok);
      begin
        @(axil.data_accepted);
        @(posedge clk);
        rst <= 1'b1;
        @(posedge clk);
        sink.clear();
        brx.clear();
        pop.clear();
        rpt.clear();
        tb_running = 1'b0;
        tb_frame = 0;
        repeat (300) @(posedge clk);
        rst <= 1'b0;
        rst_fall = cycle + 1;
        axil.read(REG_STATUS, value, read_resp, read_ok);
      end
      begin
        @(negedge rst);
        while (!axil.ar_taken && cycle < rst_fall + 100000) begin
          @(posedge clk);
          if (!rst && first_active < 0 && (s_rpt_tready || s_ntc_tready || m_map_tvalid || brx_reset || brx_lock_open || brx_lock_close)) begin
            first_active = cycle;
            first_port = s_rpt_tready ? "s_rpt_tready" : s_ntc_tready ? "s_ntc_tready" : m_map_tvalid ? "m_map_tvalid" : "a strobe";
          end
        end
      end
    join
    mirror_reset();
    if (!write_ok) fail("write in flight when rst rose got no response");
    else if (write_resp != RESP_SLVERR) fail($sformatf("write in flight when rst rose answered %0d, expected SLVERR", write_resp));
    if (!read_ok) abort_test("read waiting at rst fall got no response");
    timebase_start();
    note($sformatf("first access after rst taken %0d cycles after rst fell", axil.addr_accept_cycle - rst_fall));
    if (read_resp != RESP_OKAY) fail($sformatf("read waiting at rst fall answered %0d", read_resp));
    if (!value[1]) fail($sformatf("first access after rst accepted before STATUS.READY (STATUS 0x%08h)", value));
    // READY reaches the AXI side through a synchronizer, so the ports may open a few cycles
    // before the slave accepts again, but not earlier.
    if (first_active >= 0) begin
      note($sformatf("%s first high %0d cycles after rst fell", first_port, first_active - rst_fall));
      if (first_active < axil.addr_accept_cycle - 24)
        fail($sformatf("%s high %0d cycles after rst fell, %0d cycles before the AXI slave accepted again", first_port,
                       first_active - rst_fall, axil.addr_accept_cycle - first_active));
    end
    if (axil.addr_accept_cycle - rst_fall > 1024 + 200)
      fail($sformatf("slave idle %0d cycles after rst fell", axil.addr_accept_cycle - rst_fall));

    // everything back at reset values
    reg_expect(REG_STALE, 64, 32'hFFFF_FFFF, "STALE_FRAMES after rst");
    reg_expect(REG_FLAGS, 0, ~(32'h1 << FL_LOCK), "FLAGS after rst");
    for (int i = 0; i < 16; i++) if (i != CNT_MAP_SENT) counter_expect(i, 0, $sformatf("%0d after rst", i));
    table_read(TBL_SLA, 0, entry);
    if (entry != 0) fail($sformatf("SLA shadow entry 0 after rst 0x%032h", entry));
    table_read(TBL_SLA_ACT, 1, entry);
    if (entry != 0) fail($sformatf("SLA active entry 1 after rst 0x%032h", entry));
    table_read(TBL_ONU_ACT, 0, entry);
    if (entry != 0) fail($sformatf("ONU active entry 0 after rst 0x%032h", entry));

    // empty maps, then the population again
    maps_before = sink.maps_seen;
    empty_before = sink.maps_empty;
    wait_frame(6);
    if (sink.maps_seen == maps_before) fail("no map after rst");
    if (sink.maps_empty - empty_before != sink.maps_seen - maps_before) fail("map with records after rst");
    population(8, 2, 300, 16, 1'b1, ready);
    wait_frame(ready + 4);
    if (pop.bursts_sent == 0) fail("no burst after the population was set up again");
    brx.print_summary();
  endtask
