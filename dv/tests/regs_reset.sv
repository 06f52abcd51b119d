  // Every offset of the register map after reset, unmapped offsets, writable bits, the register
  // header against the map, then each flag and counter that the testbench can provoke is set
  // and cleared by its write.
  task automatic test_regs_reset();
    bit [31:0] value;
    bit [31:0] snap_word;
    bit [31:0] snap_cycle;
    int defines;
    int unmapped = 0;
    int sf;
    onu_t refused;

    reg_map_build();
    phy_take();
    dut_reset();
    wait_ready();

    // RESET VALUES
    // The snapshot registers come first, before any TIME_FRAME read loads them.
    reg_expect(REG_TIME_WORD, 0, 32'hFFFF_FFFF, "TIME_WORD before any TIME_FRAME read");
    reg_expect(REG_TIME_CYCLE, 0, 32'hFFFF_FFFF, "TIME_CYCLE before any TIME_FRAME read");
    foreach (reg_map[i]) begin
      reg_entry_t e = reg_map[i];
      reg_read(e.offset, value);
      if (e.name == "TIME_WORD" || e.name == "TIME_CYCLE") continue;
      if (value !== e.reset)
        fail($sformatf("%s (0x%03h) reads 0x%08h after reset, expected 0x%08h", e.name, e.offset, value, e.reset));
    end
    reg_read(REG_TIME_WORD, snap_word);
    reg_read(REG_TIME_CYCLE, snap_cycle);
    if (snap_cycle == 0 || snap_cycle > 60000)
      fail($sformatf("TIME_CYCLE snapshot %0d in frame 0 soon after reset", snap_cycle));
    else if (snap_word != (3 * snap_cycle + 1) / 2)
      fail($sformatf("TIME_WORD snapshot %0d does not belong to frame cycle %0d of a phase A frame", snap_word,
                     snap_cycle));

    // UNMAPPED OFFSETS
    for (int w = 0; w < 1024; w++) begin
      if (reg_mapped[w]) continue;
      unmapped++;
      reg_read(12'(4 * w), value);
      if (value != 0) fail($sformatf("unmapped offset 0x%03h reads 0x%08h", 4 * w, value));
    end
    for (int w = 0; w < 1024; w++) begin
      if (reg_mapped[w] || !(w % 16 == 3 || reg_mapped[(w+1)%1024] || reg_mapped[(w+1023)%1024])) continue;
      reg_write(12'(4 * w), 32'hFFFF_FFFF);
      reg_read(12'(4 * w), value);
      if (value != 0) fail($sformatf("unmapped offset 0x%03h reads 0x%08h after a write", 4 * w, value));
    end
    note($sformatf("%0d mapped offsets and %0d unmapped offsets read", reg_map.size(), unmapped));

    // WRITABLE BITS
    // All ones into every writable register, then back to the reset value. Read-only
    // registers keep their value whatever the write's response.
    foreach (reg_map[i]) begin
      reg_entry_t e = reg_map[i];
      case (e.kind)
        RK_RW, RK_SHADOW, RK_STAT: begin
          reg_write(e.offset, 32'hFFFF_FFFF);
          reg_expect(e.offset, e.writable, 32'hFFFF_FFFF, {e.name, " after writing all ones"});
          reg_write(e.offset, e.reset);
          reg_expect(e.offset, e.reset, 32'hFFFF_FFFF, {e.name, " after writing its reset value"});
        end
        RK_RO, RK_FRAME: begin
          if (e.name == "STATUS") continue;
          reg_write_any(e.offset, 32'hFFFF_FFFF);
          reg_expect(e.offset, e.reset, 32'hFFFF_FFFF, {e.name, " after a write"});
        end
        RK_CMD: begin
          // Bit 0 of CTRL and RANGE_CMD starts an action, so it stays 0 here.
          if (e.name == "TBL_CMD") continue;
          reg_write(e.offset, 32'hFFFF_FFFE);
          reg_expect(e.offset, e.reset, 32'hFFFF_FFFF, {e.name, " after writing ones to every bit but 0"});
        end
        RK_STAT_RO: begin
          reg_write_any(e.offset, 32'hFFFF_FFFF);
          reg_expect(e.offset, 0, 32'hFFFF_FFFF, {e.name, " after a write"});
        end
        default: ;
      endcase
    end

    // TABLE COMMAND
    // A read of SLA shadow entry 5 with every unlisted bit of TBL_CMD set. Only INDEX,
    // TABLE and WRITE read back.
    reg_write(REG_TBL_CMD, 32'h7FF8_FC05);
    reg_expect(REG_TBL_CMD, 32'h0000_0005, 32'hFFFF_FFFF, "TBL_CMD after a command with unlisted bits set");

    // REGISTER HEADER
    defines = header_check("sw/pk_regs.h");
    note($sformatf("%0d defines of the register header compared with the register map", defines));
    defines = header_field_check("sw/pk_regs.h");
    note($sformatf("%0d field defines of the register header compared with the specification", defines));

    // FLAGS AND COUNTERS
    timebase_start();
    wait_frame(3);
    flag_clear_check(FL_LOCK);

    // report drops of three causes
    wait_frame_cycle(3, 5000);
    rpt.push(pop.report_beat(1024, 0, tb_frame, 10));
    rpt.push(pop.report_beat(1500, 0, tb_frame, 10));
    rpt.push(pop.report_beat(5, 0, tb_frame, 10) | 64'h1000_0000_0000_0000);
    rpt.push(pop.report_beat(5, 0, tb_frame, 10));
    rpt.push(pop.report_beat(6, 1, tb_frame, 10));
    rpt.push(pop.report_beat(7, 2, tb_frame, 10));
    wait_cycles(2000);
    counter_expect(CNT_RPT_DROP_RANGE, 2, "RPT_DROP_RANGE");
    counter_expect(CNT_RPT_DROP_RSVD, 1, "RPT_DROP_RSVD");
    counter_expect(CNT_RPT_DROP_DISABLED, 3, "RPT_DROP_DISABLED");
    flag_clear_check(FL_RPT_DROP);

    // measurements with no burst expected anywhere
    for (int i = 0; i < 3; i++) begin
      meas_pulse(1000 * i + 7, i);
      wait_cycles(20);
    end
    wait_cycles(50);
    reg_expect(12'h0EC, 3, 32'hFFFF_FFFF, "MON_UNMATCHED after three stray measurements");
    flag_clear_check(17);

    // energy with no burst expected anywhere, counted only with ROGUE_EN
    wait_frame_cycle(4, 20000);
    energy_pulse(37);
    wait_cycles(50);
    reg_expect(12'h0F8, ROGUE_EN ? 37 : 0, 32'hFFFF_FFFF, "ROGUE_TOTAL after 37 lane-0 words of energy");
    reg_expect(12'h0FC, 0, 32'hFFFF_FFFF, "ROGUE_FRAME before the frame with energy ends");
    wait_frame_cycle(5, 100);
    reg_expect(12'h0FC, ROGUE_EN ? 37 : 0, 32'hFFFF_FFFF, "ROGUE_FRAME after the frame with energy");
    reg_write(12'h0FC, 32'h0);
    reg_expect(12'h0FC, ROGUE_EN ? 37 : 0, 32'hFFFF_FFFF, "ROGUE_FRAME after a write");
    if (ROGUE_EN) flag_clear_check(13);
    else begin
      flags_read(value);
      if (value[13]) fail("ROGUE flag set with ROGUE_EN = 0");
    end

    // a refused commit with a shadow write while it is pending
    refused = '{0, 3, 0, 0, 0};
    onu_write(9, refused);
    commit_start();
    reg_write(REG_STALE, 99, RESP_SLVERR);
    commit_finish(1'b0, RSN_MODE, 9);
    flag_clear_check(FL_REFUSED);
    flag_clear_check(FL_SHADOW_WR);
    reg_expect(REG_REFUSE, RSN_MODE | (9 << 16), 32'hFFFF_FFFF, "REFUSE after the flag is cleared");

    // a commit that swaps
    onu_write(9, '{0, MODE_OFF, 0, 0, 0});
    commit(1'b1, 0, -1, sf);
    flag_clear_check(FL_SWAPPED);

    // a framer stall past the deadline and the abort point of one map
    wait_frame_cycle(tb_frame + 1, 40000);
    begin
      int t = tb_frame + 2;
      sink.hold_until = word_cycle(word_index(t, -ep_abort_lead[epoch_of_map(t)])) + 200;
      wait_frame_cycle(t - 1, 63000);
    end
    counter_expect(CNT_DEADLINE_MISS, 1, "DEADLINE_MISS");
    counter_expect(CNT_MAP_ABORT, 1, "MAP_ABORT");
    flag_clear_check(FL_DEADLINE);
    flag_clear_check(FL_ABORT);

    // every counter clears on a write of any value
    wait_frame_cycle(tb_frame + 1, 8000);
    counter_read(CNT_MAP_SENT, value);
    if (value == 0) fail("MAP_SENT did not count the maps after lock");
    for (int i = 0; i < 16; i++) reg_write(REG_CNT_BASE + 12'(4 * i), 32'hA5A5_0000 + i);
    for (int i = 0; i < 15; i++) reg_write(12'h0C0 + 12'(4 * i), 32'h5A5A_0000 + i);
    for (int i = 0; i < 16; i++) counter_expect(i, 0, counter_names[i]);
    for (int i = 0; i < 15; i++) reg_expect(12'h0C0 + 12'(4 * i), 0, 32'hFFFF_FFFF, counter2_names[i]);

    // a missing frame strobe, last because it disturbs the time base
    strobe_en = 1'b0;
    wait_frame_cycle(tb_frame + 1, 2000);
    strobe_en = 1'b1;
    counter_expect(CNT_MISSING_STROBE, 1, "MISSING_STROBE");
    flag_clear_check(FL_MISSING);
    reg_write(REG_CNT_BASE + 12'(4 * CNT_MISSING_STROBE), 32'h0);
    counter_expect(CNT_MISSING_STROBE, 0, "MISSING_STROBE after its clearing write");
  endtask
