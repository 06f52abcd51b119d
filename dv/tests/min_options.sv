  // The build options as seen at the ports and registers. Without an option its unit must be
  // absent: notices taken and dropped, a statistics window of zeros, no rogue count. With all
  // options the same stimulus shows each unit present.
  task automatic test_min_options();
    localparam int ONUS = 2;
    localparam int NOTICES = 40;
    localparam int PIN_ALLOC = 0;
    int ready;
    int sf;
    bit [31:0] value;
    bit [31:0] cap;
    bit all_off = (NOTICE_EN == 0) && (STAT_EN == 0) && (ROGUE_EN == 0);
    bit all_on = (NOTICE_EN != 0) && (STAT_EN != 0) && (ROGUE_EN != 0);

    if (!all_off && !all_on) begin
      fail("min_options runs on the full or the min build only");
      return;
    end
    phy_take();
    notice_take();
    start_up();

    // CAPABILITY
    reg_read(REG_CAPABILITY, cap);
    if (cap[2:0] != (all_on ? 3'd7 : 3'd0))
      fail($sformatf("CAPABILITY bits 2:0 read %0d, expected %0d", cap[2:0], all_on ? 7 : 0));

    // NOTICE PORT
    // A pinned slot for allocation 0 of a saturated ONU, and notices for it inside the horizon.
    reg_write(12'h0BC, 0);
    reg_write(REG_PIN_BASE, (1 << 31) | 60000);
    reg_write(REG_PIN_BASE + 4, (PIN_ALLOC << 20) | 200);
    population(ONUS, 2, 1000, 16, 1'b0, ready);
    wait_frame_cycle(ready + 2, 1000);
    counters_clear();
    for (int i = 0; i < 15; i++) reg_write(12'h0C0 + 12'(4 * i), 0);
    if (!s_ntc_tready) fail("s_ntc_tready low after reset outside the cutoff read-out");
    // one beat in every cycle, far from the cutoff read-out, so every beat must be taken
    begin
      longint taken = tp_ntc_taken;
      @(posedge clk);
      for (int i = 0; i < NOTICES; i++) begin
        bit [63:0] beat = '0;
        beat[11:0] = PIN_ALLOC;
        beat[31:16] = 16'(tb_frame + 3 + i % 8);
        beat[48:32] = 17'(50 + i);
        tp_ntc_data <= beat;
        tp_ntc_valid <= 1'b1;
        @(posedge clk);
      end
      tp_ntc_valid <= 1'b0;
      repeat (2) @(posedge clk);
      if (tp_ntc_taken - taken != NOTICES)
        fail($sformatf("%0d of %0d notice beats taken in consecutive cycles", tp_ntc_taken - taken, NOTICES));
    end
    wait_frame(tb_frame + 12);
    reg_read(12'h0C0, value);
    if (value != (all_on ? NOTICES : 0)) fail($sformatf("NTC_ACCEPTED reads %0d, expected %0d", value, all_on ? NOTICES : 0));
    if (!all_on) begin
      for (int i = 1; i < 9; i++) reg_expect(12'h0C0 + 12'(4 * i), 0, 32'hFFFF_FFFF, counter2_names[i]);
      counter_expect(CNT_NOTICE_MISS, 0, "NOTICE_MISS");
      flags_read(value);
      if (value[12]) fail("NOTICE_MISS flag set in a build without notices");
    end
    if (all_on ? (tp_pinned_records == 0) : (tp_pinned_records != 0))
      fail($sformatf("%0d pinned grant records in the maps after %0d notices", tp_pinned_records, NOTICES));

    // STATISTICS WINDOW
    reg_write(12'h320, 32'h0001_0001);
    reg_expect(12'h320, all_on ? 32'h0001_0001 : 32'h0, 32'hFFFF_FFFF, "STAT_INDEX after a write");
    reg_write(12'h320, 32'h0);
    reg_read(12'h324, value);
    if (all_on ? (value == 0) : (value != 0))
      fail($sformatf("STAT_LO of allocation 0 reads %0d with grants in every map", value));
    reg_expect(12'h328, 0, 32'hFFFF_FFFF, "STAT_HI");
    reg_write(12'h32C, 32'h8000_0000);
    reg_read(12'h330, value);
    if (value[0] != all_on) fail($sformatf("STAT_STATUS reads %0d right after a clear-all write", value));
    wait_cycles(2000);
    reg_write(12'h320, 32'h1);
    reg_expect(12'h324, 0, 32'hFFFF_FFFF, "STAT_LO of allocation 1 right after a clear-all");

    // ROGUE ENERGY
    reg_write(12'h0F8, 0);
    reg_write(REG_FLAGS, 1 << 13);
    wait_frame_cycle(tb_frame + 1, 200);
    for (int i = 0; i < 5; i++) begin
      wait_cycles(3000);
      energy_pulse(9);
    end
    reg_expect(12'h0F8, ROGUE_EN ? 45 : 0, 32'hFFFF_FFFF, "ROGUE_TOTAL after energy between the bursts");
    wait_frame_cycle(tb_frame + 1, 200);
    reg_expect(12'h0FC, ROGUE_EN ? 45 : 0, 32'hFFFF_FFFF, "ROGUE_FRAME after a frame with energy");
    flags_read(value);
    if (value[13] != (ROGUE_EN != 0)) fail($sformatf("ROGUE flag reads %0d", value[13]));
  endtask
