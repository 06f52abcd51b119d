  // The RECORDS rule of the commit check at the top level. A table one record over 512 is
  // refused and changes nothing, the same table with one entry fewer swaps in.
  task automatic test_commit_records();
    localparam int BASE_ONUS = 2;
    localparam int NEW_FIRST_ONU = 2;
    localparam int NEW_ONUS = 31;
    localparam int NEW_FIRST_ALLOC = 16;
    localparam int ZERO_RATE = 4;  // enabled entries without FIXED or ASSURED, not counted
    int ready;
    int sf;
    int first_check;
    int records;
    int poll_limit;
    int counted;
    bit [31:0] value;
    bit [31:0] bank;
    bit [127:0] entry;
    sla_t last_entry;

    start_up();

    // BASE TRAFFIC
    population(BASE_ONUS, 2, 500, 16, 1'b1, ready);
    wait_frame(ready + 2);

    // TABLE ONE RECORD OVER THE LIMIT
    // Record count: enabled entries with FIXED or ASSURED above 0, plus P and P + 1 for no
    // pinned slot, plus POLL_LIMIT.
    onus_preset(NEW_FIRST_ONU, NEW_ONUS, 16, 0, NEW_FIRST_ALLOC);
    counted = 0;
    for (int a = 0; a < BASE_ONUS * 2; a++) if (sh_sla[a].en && (sh_sla[a].fixed + sh_sla[a].assured) > 0) counted++;
    poll_limit = (sh_poll >> 8) & 8'hFF;
    for (int i = 0; i < NEW_ONUS * 16; i++) begin
      int a = NEW_FIRST_ALLOC + i;
      int o = NEW_FIRST_ONU + i / 16;
      if (i < ZERO_RATE) sla_set(a, 0, 0, 100, 4, o);
      else if (i % 3 == 0) begin
        sla_set(a, 64, 0, 100, 4, o);
        counted++;
      end else begin
        sla_set(a, 0, 64, 100, 4, o);
        counted++;
      end
    end
    records = counted + 0 + 1 + poll_limit;
    note($sformatf("record count of the shadow table %0d", records));
    if (records != 513) begin
      fail($sformatf("test table has a record count of %0d, not 513", records));
      return;
    end

    // REFUSAL
    reg_read(REG_STATUS, bank);
    commit_start();
    commit_finish(1'b0, RSN_RECORDS);
    reg_read(REG_REFUSE, value);
    note($sformatf("REFUSE 0x%08h after the 513-record table", value));
    reg_read(REG_STATUS, value);
    if (value[3] != bank[3]) fail("refused commit changed the active bank");
    for (int i = 0; i < NEW_ONUS * 16; i += 61) begin
      table_read(TBL_SLA_ACT, NEW_FIRST_ALLOC + i, entry);
      if (entry != 0) fail($sformatf("SLA active entry %0d after the refused commit 0x%032h", NEW_FIRST_ALLOC + i, entry));
    end
    for (int o = NEW_FIRST_ONU; o < NEW_FIRST_ONU + NEW_ONUS; o += 7) begin
      table_read(TBL_ONU_ACT, o, entry);
      if (entry != 0) fail($sformatf("ONU active entry %0d after the refused commit 0x%016h", o, entry[63:0]));
    end
    table_read(TBL_SLA_ACT, 0, entry);
    if (entry != sla_pack(sh_sla[0])) fail("SLA active entry 0 changed by the refused commit");

    // maps of the next frames grant the old allocations only
    first_check = tb_frame + 2;
    wait_frame(first_check + 4);
    for (int t = first_check; t < first_check + 4; t++) begin
      int s = t % sink.RING;
      if (sink.map_frame[s] != t || sink.map_aborted[s]) begin
        fail($sformatf("map %0d not delivered after the refused commit", t));
        continue;
      end
      if (sink.map_ngrant[s] == 0) fail($sformatf("map %0d has no grant after the refused commit", t));
      for (int g = 0; g < sink.map_ngrant[s]; g++)
        if (sink.grant_alloc[s][g] >= BASE_ONUS * 2)
          fail($sformatf("map %0d grants allocation %0d of the refused table", t, sink.grant_alloc[s][g]));
    end

    // TABLE EXACTLY AT THE LIMIT
    last_entry = sh_sla[NEW_FIRST_ALLOC + NEW_ONUS * 16 - 1];
    last_entry.en = 1'b0;
    sla_write(NEW_FIRST_ALLOC + NEW_ONUS * 16 - 1, last_entry);
    note("record count of the shadow table 512");
    commit(1'b1, 0, -1, sf);
    reg_read(REG_REFUSE, value);
    note($sformatf("REFUSE 0x%08h after the 512-record table", value));
    table_read(TBL_SLA_ACT, NEW_FIRST_ALLOC + 5, entry);
    if (entry != sla_pack(sh_sla[NEW_FIRST_ALLOC+5])) fail("SLA active entry of the 512-record table not swapped in");
    table_read(TBL_ONU_ACT, NEW_FIRST_ONU + NEW_ONUS - 1, entry);
    if (entry[63:0] != onu_pack(sh_onu[NEW_FIRST_ONU+NEW_ONUS-1]))
      fail("ONU active entry of the 512-record table not swapped in");

    // the new ONUs come into service and their allocations are granted
    ready = service_frame(sf, NEW_ONUS);
    wait_frame(ready + 3);
    begin
      int s = (ready + 1) % sink.RING;
      int fresh = 0;
      for (int g = 0; g < sink.map_ngrant[s]; g++) if (sink.grant_alloc[s][g] >= NEW_FIRST_ALLOC) fresh++;
      note($sformatf("map %0d has %0d grant records, %0d of the new allocations", ready + 1, sink.map_ngrant[s], fresh));
    end
    flags_read(value);
    if (value[FL_REFUSED]) fail("REFUSED set by the 512-record table");
  endtask
