  // Shadow reads through the table window while a commit check runs on the same shadow port.
  // A passing check is read back to back from the COMMIT write until the check has ended, then
  // again just after copy-back. Refused checks end by clearing CTRL.COMMIT, so the read is
  // aimed across that end a few AXI cycles later on every pass. Every read must return the
  // entry as written, and every shadow write during a check must be refused.
  bit [127:0] written_sla[int];
  bit [63:0] written_onu[int];
  bit [31:0] last_table_command = 32'h0;
  int read_set_sla[4] = '{3, 0, 5, 700};
  int read_set_onu[3] = '{1, 2, 200};
  int window_reads = 0;
  longint window_read_accept;
  longint window_read_answer;

  task automatic shadow_read_check(int table_id, int index, string when);
    bit [31:0] command = {13'h0, 3'(table_id), 6'h0, 10'(index)};
    bit [127:0] want = (table_id == TBL_SLA) ? written_sla[index] : {64'h0, written_onu[index]};
    bit [127:0] entry;
    bit [31:0] word;

    reg_write(REG_TBL_CMD, command);
    window_read_accept = axil.addr_accept_cycle;
    window_read_answer = cycle;
    last_table_command = command;
    for (int i = 0; i < 4; i++) begin
      reg_read(REG_TBL_DATA0 + 12'(4 * i), word);
      entry[32*i+:32] = word;
    end
    window_reads++;
    if (entry != want)
      fail($sformatf("%s: TBL_CMD 0x%08h read 0x%08h_%08h_%08h_%08h, written 0x%08h_%08h_%08h_%08h", when,
                     command, entry[127:96], entry[95:64], entry[63:32], entry[31:0], want[127:96],
                     want[95:64], want[63:32], want[31:0]));
  endtask

  // One read of every entry of the read set, SLA and ONU entries in turn.
  task automatic read_set_check(string when);
    for (int i = 0; i < 4; i++) begin
      shadow_read_check(TBL_SLA, read_set_sla[i], when);
      if (i < 3) shadow_read_check(TBL_ONU, read_set_onu[i], when);
    end
  endtask

  // A shadow table write while CTRL.COMMIT reads 1. It must answer SLVERR and leave both the
  // entry and TBL_CMD as they were.
  task automatic shadow_write_refused(int table_id, int index, bit [127:0] entry);
    table_write(table_id, index, entry, (table_id == TBL_SLA) ? 4 : 2, RESP_SLVERR);
    reg_expect(REG_TBL_CMD, last_table_command, 32'hFFFF_FFFF, "TBL_CMD after a refused table write");
    shadow_read_check(table_id, index, "after a refused shadow write");
  endtask

  task automatic refused_commit_start(output longint accepted);
    reg_write(REG_FLAGS, (1 << FL_REFUSED) | (1 << FL_SHADOW_WR) | (1 << FL_SWAPPED));
    reg_write(REG_CTRL, 32'h1);
    accepted = axil.addr_accept_cycle;
  endtask

  // Polls CTRL until COMMIT reads 0, and returns the handshake cycles of the last read of 1
  // and the first read of 0.
  task automatic commit_fall_wait(longint limit, output longint last_one, output longint first_zero);
    bit [31:0] value;
    last_one = -1;
    first_zero = -1;
    do begin
      reg_read(REG_CTRL, value);
      if (value[0]) last_one = axil.addr_accept_cycle;
      else first_zero = axil.addr_accept_cycle;
    end while (value[0] && cycle < limit);
  endtask

  task automatic refusal_expect(int reason, int index, bit shadow_written, string when);
    bit [31:0] value;
    flags_read(value);
    if (!value[FL_REFUSED]) fail($sformatf("%s: REFUSED clear after the check", when));
    if (value[FL_SWAPPED]) fail($sformatf("%s: refused commit set SWAPPED", when));
    if (value[FL_SHADOW_WR] != shadow_written)
      fail($sformatf("%s: SHADOW_WR reads %0d, expected %0d", when, value[FL_SHADOW_WR], shadow_written));
    reg_read(REG_REFUSE, value);
    if (value[3:0] != reason || value[25:16] != index)
      fail($sformatf("%s: REFUSE.REASON %0d INDEX %0d, expected %0d and %0d", when, value[3:0], value[25:16],
                     reason, index));
  endtask

  task automatic test_commit_window_read();
    localparam int AIMS = 13;
    localparam int AIM_STEP = 8;  // clk cycles, three AXI cycles
    int sf;
    int reason;
    int index;
    int swap_bank;
    int before_end = 0;
    int after_end = 0;
    longint accepted;
    longint last_one;
    longint first_zero;
    longint end_low = 0;
    longint end_high = 1 << 30;
    longint lead_min = 1 << 30;
    bit [31:0] value;
    bit [127:0] entry;
    sla_t changed;
    onu_t moved;

    start_up();
    pop.place_onus(sh_teq);

    // BANK THAT PASSES THE CHECK
    onu_write(1, '{pop.eqd_req[1], MODE_PRESET, 0, 0, 4});
    onu_write(2, '{pop.eqd_req[2], MODE_PRESET, 1, 4, 2});
    written_onu[1] = onu_pack(sh_onu[1]);
    written_onu[2] = onu_pack(sh_onu[2]);
    for (int a = 0; a < 6; a++) begin
      int fixed = (a == 3) ? 'h283 : 64 * (4 + a) + 5 * a + 1;
      sla_set(a, fixed, 64 * (150 + 10 * a) + a + 3, 20000 + 97 * a, 8 + a, (a < 4) ? 1 : 2);
      written_sla[a] = sla_pack(sh_sla[a]);
    end
    pop.saturate(0);
    pop.load[4] = 64 * 200;

    // disabled entries with their reserved bits set
    written_sla[700] = {32'h7A5C_3D11, 32'h15E0_2C4B, 32'hC0DE_0A11, 32'h9B00_0284};
    table_write(TBL_SLA, 700, written_sla[700]);
    written_onu[200] = {32'h6C2B_A9E4, 32'h5D3A_17C4};
    table_write(TBL_ONU, 200, {64'h0, written_onu[200]}, 2);
    if (written_sla[3][31:0] != 32'h0000_0283) fail("SLA entry 3 not written with DATA0 0x00000283");
    read_set_check("before the commit");

    // READS FROM THE COMMIT WRITE ON
    commit_start();
    sf = commit_sf;
    accepted = axil.addr_accept_cycle;
    shadow_read_check(TBL_SLA, 3, "first read after the COMMIT write");
    if (last_table_command != 32'h0000_0003) fail("SLA read command is not 0x00000003");
    shadow_read_check(TBL_ONU, 1, "second read after the COMMIT write");
    if (last_table_command != 32'h0001_0001) fail("ONU read command is not 0x00010001");
    note($sformatf("first two reads done %0d cycles after the COMMIT write", cycle - accepted));

    changed = sh_sla[0];
    changed.weight = 200;
    changed.fixed = changed.fixed + 1;
    shadow_write_refused(TBL_SLA, 0, sla_pack(changed));
    moved = sh_onu[2];
    moved.count = 3;
    shadow_write_refused(TBL_ONU, 2, {64'h0, onu_pack(moved)});
    flag_expect(FL_SHADOW_WR, 1'b1, "SHADOW_WR");
    while (cycle < accepted + 3000) read_set_check("during the passing check");
    note($sformatf("%0d window reads by %0d cycles after the COMMIT write", window_reads, cycle - accepted));
    flag_expect(FL_REFUSED, 1'b0, "REFUSED");
    reg_read(REG_CTRL, value);
    if (!value[0]) fail("CTRL.COMMIT reads 0 before the swap of a passing commit");

    // SWAP AND COPY-BACK
    wait_frame_cycle(sf - 1, 30000);
    read_set_check("after the check, before the swap");
    wait_frame_cycle(sf - 1, 60000);
    flag_expect(FL_REFUSED, 1'b0, "REFUSED");
    flag_expect(FL_SWAPPED, 1'b0, "SWAPPED");
    epoch_push(sf);

    // Reads during copy-back may see a partial entry, so the first read follows the fall.
    wait_frame(sf);
    commit_fall_wait(cycle + 100000, last_one, first_zero);
    if (first_zero < 0) fail("CTRL.COMMIT still 1 100,000 cycles after the swap");
    read_set_check("just after copy-back");
    note($sformatf("copy-back ended %0d to %0d cycles after word 0 of frame %0d", last_one - frame_start(sf),
                   first_zero - frame_start(sf), sf));
    flag_expect(FL_SWAPPED, 1'b1, "SWAPPED");
    reg_read(REG_STATUS, value);
    if (value[3] == commit_status[3]) fail("STATUS.BANK unchanged after the swap");
    swap_bank = value[3];
    table_read(TBL_SLA_ACT, 3, entry);
    if (entry != written_sla[3]) fail($sformatf("SLA active entry 3 reads 0x%032h after the swap", entry));
    table_read(TBL_ONU_ACT, 1, entry);
    if (entry != {64'h0, written_onu[1]}) fail($sformatf("ONU active entry 1 reads 0x%032h after the swap", entry));

    // BANK REFUSED AT ITS LAST RULE
    // RANGE_FIT is the last rule, so the refused check has read both shadow tables whole.
    onu_write(9, '{0, MODE_RANGE, 0, 16, 1});
    written_onu[9] = onu_pack(sh_onu[9]);
    wait_cycles(50);
    sb.model.ref_check(reason, index);
    if (reason != RSN_RANGE_FIT || index != 9)
      fail($sformatf("the model refuses the bank with reason %0d index %0d, the rule with 11 and 9", reason, index));

    // end of the check, bracketed from four polling phases
    for (int pass = 0; pass < 4; pass++) begin
      refused_commit_start(accepted);
      wait_cycles(3 * pass);
      commit_fall_wait(accepted + 10000, last_one, first_zero);
      if (first_zero < 0) begin
        fail("refused commit still pending 10,000 cycles after its COMMIT write");
        return;
      end
      if (last_one - accepted > end_low) end_low = last_one - accepted;
      if (first_zero - accepted < end_high) end_high = first_zero - accepted;
      refusal_expect(RSN_RANGE_FIT, 9, 1'b0, "polled check");
      for (int i = 0; i < 8; i++) begin
        longint issued = cycle;
        reg_read(REG_CTRL, value);
        if (axil.addr_accept_cycle - issued < lead_min) lead_min = axil.addr_accept_cycle - issued;
      end
    end
    note($sformatf("refused check ends %0d to %0d cycles after the COMMIT write", end_low, end_high));
    if (end_high < end_low) fail("the polled ends of the refused check do not agree");
    if (end_low < 600) fail($sformatf("refused check ended %0d cycles after the COMMIT write, too early to aim at", end_low));

    // back to back through a whole refused check, with CTRL between the reads
    for (int pass = 0; pass < 2; pass++) begin
      int after_fall = 0;
      refused_commit_start(accepted);
      wait_cycles(5 * pass);
      while (after_fall < 4 && cycle < accepted + 10000) begin
        shadow_read_check(pass ? TBL_ONU : TBL_SLA, pass ? read_set_onu[after_fall % 3] : read_set_sla[after_fall],
                          "back to back in a refused check");
        shadow_read_check(pass ? TBL_SLA : TBL_ONU, pass ? 3 : 1, "back to back in a refused check");
        reg_read(REG_CTRL, value);
        if (!value[0]) after_fall++;
      end
      refusal_expect(RSN_RANGE_FIT, 9, 1'b0, "back-to-back check");
    end

    // READ AIMED ACROSS THE END
    $display("table  index  read taken  answered  end of check  offset");
    for (int pass = 0; pass < 2 * AIMS; pass++) begin
      int table_id = (pass < AIMS) ? TBL_SLA : TBL_ONU;
      int table_index = (table_id == TBL_SLA) ? read_set_sla[pass % 4] : read_set_onu[pass % 3];
      longint aim = (end_low + end_high) / 2 - 6 * AIM_STEP + (pass % AIMS) * AIM_STEP;
      longint offset;

      refused_commit_start(accepted);
      if (pass % 2 == 0) begin
        changed = sh_sla[5];
        changed.maxr = changed.maxr + pass + 1;
        table_write(TBL_SLA, 5, sla_pack(changed), 4, RESP_SLVERR);
      end else begin
        moved = sh_onu[1];
        moved.prof = 3;
        table_write(TBL_ONU, 1, {64'h0, onu_pack(moved)}, 2, RESP_SLVERR);
      end
      while (cycle < accepted + aim - lead_min) @(posedge clk);
      shadow_read_check(table_id, table_index, $sformatf("read aimed %0d cycles after the COMMIT write", aim));
      offset = window_read_accept - accepted;
      if (offset < end_low) before_end++;
      if (offset > end_high) after_end++;
      $display("%5s  %5d  %10d  %8d  %5d..%-6d  %6d", (table_id == TBL_SLA) ? "SLA" : "ONU", table_index, offset,
               window_read_answer - accepted, end_low, end_high, offset - (end_low + end_high) / 2);
      shadow_read_check(TBL_SLA, 3, "read following the aimed one");
      shadow_read_check(TBL_ONU, 1, "read following the aimed one");
      commit_fall_wait(accepted + 10000, last_one, first_zero);
      if (first_zero < 0) fail("refused commit still pending 10,000 cycles after its COMMIT write");
      refusal_expect(RSN_RANGE_FIT, 9, 1'b1, "aimed read");
      read_set_check("after the refused check");
    end
    note($sformatf("%0d aimed reads taken before the end of the check and %0d after it", before_end, after_end));
    if (before_end == 0 || after_end == 0) fail("the aimed reads do not straddle the end of the check");

    reg_read(REG_STATUS, value);
    if (value[3] != swap_bank) fail("a refused commit changed STATUS.BANK");
    note($sformatf("%0d shadow reads through the window", window_reads));
    wait_frame(tb_frame + 2);
    counter_expect(CNT_MAP_ABORT, 0, "MAP_ABORT");
  endtask
