  // Identity and reset values of the registers, then one empty map per planned frame.
  task automatic test_smoke();
    bit [31:0] value;
    start_up();
    reg_expect(REG_ID, 32'h504B_4442, 32'hFFFF_FFFF, "ID");
    reg_expect(REG_VERSION, 32'h0001_0000, 32'hFFFF_FFFF, "VERSION");
    reg_expect(REG_CAPABILITY, {8'd10, 8'd8, 13'd0, ROGUE_EN != 0, STAT_EN != 0, NOTICE_EN != 0},
               32'hFFFF_FFFF, "CAPABILITY");
    reg_expect(REG_STATUS, 32'h2, 32'h1E, "STATUS");
    reg_expect(REG_CUTOFF, 50000, 32'hFFFF_FFFF, "CUTOFF");
    reg_expect(REG_DEADLINE, 60000, 32'hFFFF_FFFF, "DEADLINE");
    reg_expect(REG_POLL, 32'h0008_1008, 32'hFFFF_FFFF, "POLL");
    reg_expect(REG_STALE, 64, 32'hFFFF_FFFF, "STALE_FRAMES");
    reg_expect(REG_T_EQ, 10000, 32'hFFFF_FFFF, "T_EQ");
    reg_expect(REG_TX_LATENCY, 2000, 32'hFFFF_FFFF, "TX_LATENCY");
    reg_expect(REG_EQD_MAX, 1600000, 32'hFFFF_FFFF, "EQD_MAX");
    reg_expect(REG_PROF_BASE, 32'h5020_4020, 32'hFFFF_FFFF, "PROF0_A");
    reg_expect(REG_PROF_BASE + 4, 32'h0000_2808, 32'hFFFF_FFFF, "PROF0_B");
    reg_expect(12'hFFC, 32'h0, 32'hFFFF_FFFF, "unmapped");
    reg_write(12'hFFC, 32'h1234_5678);
    reg_write(REG_STALE, 32'h55, RESP_OKAY);
    reg_expect(REG_STALE, 32'h55, 32'hFFFF_FFFF, "STALE_FRAMES after write");
    begin
      bit [1:0] resp;
      bit ok;
      axil.write(REG_STALE, 32'h77, 4'h3, resp, ok);
      if (!ok || resp != RESP_SLVERR) fail("partial WSTRB write not answered SLVERR");
    end
    reg_expect(REG_STALE, 32'h55, 32'hFFFF_FFFF, "STALE_FRAMES after partial write");

    wait_frame(3);
    reg_read(REG_TIME_FRAME, value);
    if (value != 3) fail($sformatf("TIME_FRAME reads %0d in frame 3", value));
    wait_frame(8);
    reg_read(REG_STATUS, value);
    if (!value[0]) fail("STATUS.LOCKED clear after seven frames of strobes in place");
    if (sink.maps_seen < 4) fail($sformatf("%0d maps by frame 8", sink.maps_seen));
    if (sink.maps_empty != sink.maps_seen) fail("a map after reset is not empty");
    note($sformatf("maps %0d, empty %0d", sink.maps_seen, sink.maps_empty));
  endtask
