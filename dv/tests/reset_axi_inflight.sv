  // An AXI-only reset with a write or a read in flight, at several points of the crossing.
  // A write is applied whole or not at all, and the next access gets its own response.
  task automatic test_reset_axi_inflight();
    int ready;
    bit [31:0] value;
    bit [31:0] again;
    bit [1:0] resp;
    bit ok;
    int applied = 0;

    start_up();
    population(4, 2, 300, 16, 1'b1, ready);
    wait_frame(ready + 1);

    for (int delay = 0; delay < 12; delay++) begin
      bit [31:0] old_value = 32'h10 + delay;
      bit [31:0] new_value = 32'h80 + delay;
      global_write(REG_STALE, old_value);

      // write in flight
      fork
        axil.write(REG_STALE, new_value, 4'hF, resp, ok);
        begin
          @(axil.data_accepted);
          repeat (delay) @(posedge aclk);
          aresetn <= 1'b0;
        end
      join
      repeat (4) @(posedge aclk);
      aresetn <= 1'b1;
      axil.read(REG_STALE, value, resp, ok);
      if (!ok || resp != RESP_OKAY) fail($sformatf("delay %0d: first read after AXI reset answered %0d", delay, resp));
      else if (value != old_value && value != new_value)
        fail($sformatf("delay %0d: STALE_FRAMES reads 0x%08h after a write cut by reset, expected 0x%08h or 0x%08h",
                       delay, value, old_value, new_value));
      if (value == new_value) applied++;
      reg_read(REG_STALE, again);
      if (again != value) fail($sformatf("delay %0d: STALE_FRAMES reads 0x%08h then 0x%08h", delay, value, again));
      sh_stale = value;

      // read in flight, then a read of another register
      fork
        axil.read(REG_ID, value, resp, ok);
        begin
          @(axil.addr_accepted);
          repeat (delay) @(posedge aclk);
          aresetn <= 1'b0;
        end
      join
      repeat (4) @(posedge aclk);
      aresetn <= 1'b1;
      axil.read(REG_VERSION, value, resp, ok);
      if (!ok || resp != RESP_OKAY || value != 32'h0001_0000)
        fail($sformatf("delay %0d: read of VERSION after a read cut by reset answered %0d with 0x%08h",
                       delay, resp, value));
    end
    note($sformatf("%0d of 12 writes cut by the reset were applied", applied));
    reg_expect(REG_ID, 32'h504B_4442, 32'hFFFF_FFFF, "ID");
    counter_expect(CNT_SLIP, 0, "SLIP");
  endtask
