  // REGISTER MAP
  // Every offset of the register map with its access, reset value and writable bits.
  typedef enum {
    RK_RO,      // read only
    RK_RW,      // read and write, takes effect at once
    RK_SHADOW,  // shadow configuration
    RK_CMD,     // a write starts an action
    RK_W1C,     // write one to clear
    RK_TIME,    // time snapshot
    RK_COUNTER, // a write clears
    RK_FRAME,   // rogue words of the last frame, a write is ignored
    RK_STAT,    // statistics window, read and write
    RK_STAT_RO, // statistics window, read only
    RK_STAT_WO, // statistics clear, write only
    RK_POP      // a read pops the discovery log
  } reg_kind_e;

  typedef struct {
    string name;
    bit [11:0] offset;
    reg_kind_e kind;
    bit [31:0] reset;
    bit [31:0] writable;
    int stride;  // header macro stride of an indexed register, 0 for a single one
  } reg_entry_t;

  reg_entry_t reg_map[$];
  bit reg_mapped[1024];

  function automatic void reg_add(string name, int offset, reg_kind_e kind, bit [31:0] reset,
                                  bit [31:0] writable = 32'h0, int stride = 0);
    reg_entry_t e;
    e.name = name;
    e.offset = 12'(offset);
    e.kind = kind;
    e.reset = reset;
    e.writable = writable;
    e.stride = stride;
    reg_map.push_back(e);
    reg_mapped[offset/4] = 1'b1;
  endfunction

  string counter_names[16] = '{
      "RPT_ACCEPTED", "RPT_DROP_RANGE", "RPT_DROP_DISABLED", "RPT_DROP_ONU", "RPT_DROP_INACTIVE",
      "RPT_DROP_RSVD", "RPT_DROP_TAG", "STALE", "MAP_SENT", "MAP_ABORT", "DEADLINE_MISS",
      "MISSING_STROBE", "SLIP", "DBA_CUT", "BRX_LATE", "NOTICE_MISS"
  };

  string counter2_names[15] = '{
      "NTC_ACCEPTED", "NTC_LATE", "NTC_HORIZON", "NTC_NO_SLOT", "NTC_REASSIGNED", "NTC_DISABLED",
      "NTC_EXPIRED", "NTC_TRUNCATED", "NTC_QW_DROP", "RANGE_FAIL", "DISC_OVF", "MON_UNMATCHED",
      "MON_MISSING", "MON_SUSPEND", "ROGUE_TOTAL"
  };

  string flag_names[19] = '{
      "MISSING", "SLIP", "DEADLINE", "ABORT", "REFUSED", "SHADOW_WR", "RPT_DROP", "STALE",
      "SWAPPED", "LOCK", "RANGE_FAIL", "SUSPEND", "NOTICE_MISS", "ROGUE", "BRX_LATE", "DISC_OVF",
      "RANGED", "UNMATCHED", "MISS_BURST"
  };

  string reason_names[13] = '{
      "NONE", "ALLOC_RANGE", "ALLOC_ONU", "RATE", "PIN_OVERLAP", "PIN_FRAME", "PROFILE",
      "TIMELINE", "ADMISSION", "RECORDS", "MODE", "RANGE_FIT", "MONITOR"
  };

  function automatic bit [31:0] capability_value();
    return {8'd10, 8'd8, 13'd0, ROGUE_EN != 0, STAT_EN != 0, NOTICE_EN != 0};
  endfunction

  function automatic void reg_map_build();
    reg_map.delete();
    for (int i = 0; i < 1024; i++) reg_mapped[i] = 1'b0;
    reg_add("ID", 'h000, RK_RO, 32'h504B_4442);
    reg_add("VERSION", 'h004, RK_RO, 32'h0001_0000);
    reg_add("CAPABILITY", 'h008, RK_RO, capability_value());
    reg_add("CTRL", 'h010, RK_CMD, 0);
    reg_add("STATUS", 'h014, RK_RO, 32'h2);  // READY, since no access is taken before it
    reg_add("REFUSE", 'h018, RK_RO, 0);
    reg_add("FLAGS", 'h020, RK_W1C, 0);
    reg_add("IRQ_EN", 'h024, RK_RW, 0, 32'h0007_FFFF);
    reg_add("TIME_FRAME", 'h030, RK_TIME, 0);
    reg_add("TIME_WORD", 'h034, RK_TIME, 0);
    reg_add("TIME_CYCLE", 'h038, RK_TIME, 0);
    for (int i = 0; i < 16; i++) reg_add(counter_names[i], 'h040 + 4 * i, RK_COUNTER, 0);
    reg_add("CUTOFF", 'h080, RK_SHADOW, 50000, 32'h0001_FFFF);
    reg_add("DEADLINE", 'h084, RK_SHADOW, 60000, 32'h0001_FFFF);
    reg_add("POLL", 'h088, RK_SHADOW, 32'h0008_1008, 32'hFFFF_FFFF);
    reg_add("STALE_FRAMES", 'h08C, RK_SHADOW, 64, 32'h0000_00FF);
    reg_add("QW_ALLOW", 'h090, RK_SHADOW, 0, 32'h0001_FFFF);
    reg_add("T_EQ", 'h094, RK_SHADOW, 10000, 32'h0001_FFFF);
    reg_add("TX_LATENCY", 'h098, RK_SHADOW, 2000, 32'h0000_FFFF);
    reg_add("EQD_MAX", 'h09C, RK_SHADOW, 1600000, 32'h003F_FFFF);
    reg_add("RESP_TIME", 'h0A0, RK_SHADOW, 0, 32'h0000_FFFF);
    reg_add("DISC_PERIOD", 'h0A4, RK_SHADOW, 0, 32'h0000_FFFF);
    reg_add("DISC_SPREAD", 'h0A8, RK_SHADOW, 0, 32'h0001_FFFF);
    reg_add("RANGE_RETRY", 'h0AC, RK_SHADOW, 3, 32'h0000_000F);
    reg_add("RANGE_CMD", 'h0B0, RK_CMD, 0);
    reg_add("DRIFT_WINDOW", 'h0B4, RK_RW, 512, 32'h0000_FFFF);
    reg_add("DRIFT_THRESH", 'h0B8, RK_RW, 32'h0004_0010, 32'h000F_FFFF);
    reg_add("MISS_LIMIT", 'h0BC, RK_RW, 4, 32'h0000_00FF);
    for (int i = 0; i < 15; i++) reg_add(counter2_names[i], 'h0C0 + 4 * i, RK_COUNTER, 0);
    reg_add("ROGUE_FRAME", 'h0FC, RK_FRAME, 0);
    for (int p = 0; p < 4; p++) begin
      reg_add("PROF_A", 'h100 + 8 * p, RK_SHADOW, 32'h5020_4020, 32'hFFFF_FFFF, 8);
      reg_add("PROF_B", 'h104 + 8 * p, RK_SHADOW, 32'h0000_2808, 32'h0000_FFFF, 8);
    end
    for (int s = 0; s < 32; s++) begin
      reg_add("PIN_A", 'h200 + 8 * s, RK_SHADOW, 0, 32'h8001_FFFF, 8);
      reg_add("PIN_B", 'h204 + 8 * s, RK_SHADOW, 0, 32'h3FF1_FFFF, 8);
    end
    reg_add("TBL_CMD", 'h300, RK_CMD, 0);
    for (int w = 0; w < 4; w++) reg_add("TBL_DATA", 'h310 + 4 * w, RK_RW, 0, 32'hFFFF_FFFF, 4);
    reg_add("STAT_INDEX", 'h320, RK_STAT, 0, STAT_EN ? 32'h0001_03FF : 32'h0);
    reg_add("STAT_LO", 'h324, RK_STAT_RO, 0);
    reg_add("STAT_HI", 'h328, RK_STAT_RO, 0);
    reg_add("STAT_CLEAR", 'h32C, RK_STAT_WO, 0);
    reg_add("STAT_STATUS", 'h330, RK_STAT_RO, 0);
    reg_add("DISC_LOG", 'h340, RK_POP, 0);
    reg_add("DISC_LOG_LEVEL", 'h344, RK_RO, 0);
    reg_add("MON_ONU", 'h350, RK_RO, 0);
    reg_add("RANGE_ONU", 'h354, RK_RO, 0);
  endfunction

  function automatic int reg_find(string name);
    foreach (reg_map[i]) if (reg_map[i].name == name) return i;
    return -1;
  endfunction

  // REGISTER HEADER
  // Reads sw/pk_regs.h and compares its offsets, reset values, counter offsets, flag bits and
  // refusal codes with the tables above. The header is plain #defines, so a line scan is enough.
  function automatic int text_find(string s, string pattern, int from = 0);
    for (int i = from; i + pattern.len() <= s.len(); i++)
      if (s.substr(i, i + pattern.len() - 1) == pattern) return i;
    return -1;
  endfunction

  function automatic longint text_number(string s, int from, bit hex);
    longint value = 0;
    int i = from;
    while (i < s.len()) begin
      byte c = s[i];
      if (c >= "0" && c <= "9") value = value * (hex ? 16 : 10) + (c - "0");
      else if (hex && c >= "a" && c <= "f") value = value * 16 + (c - "a" + 10);
      else if (hex && c >= "A" && c <= "F") value = value * 16 + (c - "A" + 10);
      else break;
      i++;
    end
    return value;
  endfunction

  // The #define lines of the header, or none with a failure when it cannot be read.
  function automatic void header_defines(string path, ref string lines[$]);
    int fd;
    string line;
    lines.delete();
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open the register header %s", path));
      return;
    end
    while ($fgets(line, fd) > 0)
      if (line.len() >= 8 && line.substr(0, 7) == "#define ") lines.push_back(line);
    $fclose(fd);
  endfunction

  function automatic int header_check(string path);
    string lines[$];
    string word;
    string name;
    int checked = 0;
    bit seen[string];

    header_defines(path, lines);
    foreach (lines[l]) begin
      string line = lines[l];
      int open;
      int at;
      void'($sscanf(line, "#define %s", word));
      open = text_find(word, "(");
      name = (open > 0) ? word.substr(0, open - 1) : word;

      // register and counter offsets
      if (text_find(name, "PK_REG_") == 0 || text_find(name, "PK_CNT_") == 0) begin
        string short_name = name.substr(7, name.len() - 1);
        int index = reg_find(short_name);
        longint base;
        at = text_find(line, "0x", 8);
        if (at < 0) continue;
        base = text_number(line, at + 2, 1'b1);
        checked++;
        seen[short_name] = 1'b1;
        if (index < 0) fail($sformatf("register header names %s at 0x%03h, which the register map lacks", name, base));
        else if (reg_map[index].offset != base)
          fail($sformatf("register header puts %s at 0x%03h, the register map at 0x%03h", name, base,
                         reg_map[index].offset));
        else if (reg_map[index].stride != 0) begin
          int star = text_find(line, "u * (", at);
          int plus = text_find(line, "+ ", at);
          longint stride = (star > 0 && plus > 0) ? text_number(line, plus + 2, 1'b0) : -1;
          if (stride != reg_map[index].stride)
            fail($sformatf("register header steps %s by %0d, the register map by %0d", name, stride,
                           reg_map[index].stride));
        end
      end

      // reset values
      if (text_find(name, "PK_RST_") == 0) begin
        string short_name = name.substr(7, name.len() - 1);
        int index = reg_find(short_name);
        string value;
        longint reset;
        checked++;
        void'($sscanf(line, "#define %s %s", word, value));
        if (value.len() > 2 && value.substr(0, 1) == "0x") reset = text_number(value, 2, 1'b1);
        else reset = text_number(value, 0, 1'b0);
        if (index < 0) fail($sformatf("register header gives a reset value for %s, which the register map lacks", name));
        else if (reg_map[index].reset != reset)
          fail($sformatf("register header gives %s as 0x%08h, the register map 0x%08h", name, reset,
                         reg_map[index].reset));
        seen[{"RST_", short_name}] = 1'b1;
      end

      // flag bits
      if (text_find(name, "PK_FL_") == 0) begin
        string short_name = name.substr(6, name.len() - 1);
        int bit_index = -1;
        checked++;
        if (short_name == "ALL") begin
          at = text_find(line, "0x", 8);
          if (at < 0 || text_number(line, at + 2, 1'b1) != 32'h0007_FFFF)
            fail("register header PK_FL_ALL is not bits 18:0");
          continue;
        end
        for (int b = 0; b < 19; b++) if (flag_names[b] == short_name) bit_index = b;
        at = text_find(line, "<<", 8);
        if (bit_index < 0) fail($sformatf("register header names flag %s, which FLAGS lacks", name));
        else if (at < 0 || text_number(line, at + 3, 1'b0) != bit_index)
          fail($sformatf("register header puts flag %s away from bit %0d", name, bit_index));
        seen[{"FL_", short_name}] = 1'b1;
      end

      // refusal reasons
      if (text_find(name, "PK_RSN_") == 0) begin
        string short_name = name.substr(7, name.len() - 1);
        int code = -1;
        string value;
        checked++;
        for (int r = 0; r < 13; r++) if (reason_names[r] == short_name) code = r;
        void'($sscanf(line, "#define %s %s", word, value));
        if (code < 0) fail($sformatf("register header names refusal %s, which the commit check lacks", name));
        else if (text_number(value, 0, 1'b0) != code)
          fail($sformatf("register header gives refusal %s code %s, the commit check %0d", name, value, code));
        seen[{"RSN_", short_name}] = 1'b1;
      end
    end

    // every register, flag and reason of the specification has its define
    foreach (reg_map[i])
      if (!seen.exists(reg_map[i].name)) fail($sformatf("register header has no define for %s", reg_map[i].name));
    foreach (reg_map[i])
      if ((reg_map[i].kind == RK_SHADOW || (reg_map[i].kind == RK_RW && reg_map[i].reset != 0)) &&
          !seen.exists({"RST_", reg_map[i].name}))
        fail($sformatf("register header has no reset value for %s", reg_map[i].name));
    for (int b = 0; b < 19; b++)
      if (!seen.exists({"FL_", flag_names[b]})) fail($sformatf("register header has no define for flag %s", flag_names[b]));
    for (int r = 1; r < 13; r++)
      if (!seen.exists({"RSN_", reason_names[r]})) fail($sformatf("register header has no define for refusal %s", reason_names[r]));
    return checked;
  endfunction

  // REGISTER HEADER FIELDS
  // Every field mask and single-bit define of the header, as the specification places it.
  bit [31:0] header_fields[string];

  function automatic void header_fields_build();
    header_fields["PK_CAP_NOTICE"] = 32'h0000_0001;
    header_fields["PK_CAP_STAT"] = 32'h0000_0002;
    header_fields["PK_CAP_ROGUE"] = 32'h0000_0004;
    header_fields["PK_CAP_LOG2_ONU_MASK"] = 32'h00FF_0000;
    header_fields["PK_CAP_LOG2_ALLOC_MASK"] = 32'hFF00_0000;
    header_fields["PK_CTRL_COMMIT"] = 32'h0000_0001;
    header_fields["PK_STATUS_LOCKED"] = 32'h0000_0001;
    header_fields["PK_STATUS_READY"] = 32'h0000_0002;
    header_fields["PK_STATUS_COMMIT"] = 32'h0000_0004;
    header_fields["PK_STATUS_BANK"] = 32'h0000_0008;
    header_fields["PK_STATUS_DBA_BUSY"] = 32'h0000_0010;
    header_fields["PK_REFUSE_REASON_MASK"] = 32'h0000_000F;
    header_fields["PK_REFUSE_INDEX_MASK"] = 32'h03FF_0000;
    header_fields["PK_WORD_MASK"] = 32'h0001_FFFF;
    header_fields["PK_POLL_PERIOD_MASK"] = 32'h0000_00FF;
    header_fields["PK_POLL_LIMIT_MASK"] = 32'h0000_FF00;
    header_fields["PK_POLL_WORDS_MASK"] = 32'hFFFF_0000;
    header_fields["PK_STALE_FRAMES_MASK"] = 32'h0000_00FF;
    header_fields["PK_TX_LATENCY_MASK"] = 32'h0000_FFFF;
    header_fields["PK_EQD_MAX_MASK"] = 32'h003F_FFFF;
    header_fields["PK_RESP_TIME_MASK"] = 32'h0000_FFFF;
    header_fields["PK_DISC_PERIOD_MASK"] = 32'h0000_FFFF;
    header_fields["PK_DISC_SPREAD_MASK"] = 32'h0001_FFFF;
    header_fields["PK_RANGE_RETRY_MASK"] = 32'h0000_000F;
    header_fields["PK_RANGE_CMD_DISC_NOW"] = 32'h0000_0001;
    header_fields["PK_DRIFT_WINDOW_MASK"] = 32'h0000_FFFF;
    header_fields["PK_DRIFT_THRESH_MASK"] = 32'h0000_FFFF;
    header_fields["PK_DRIFT_SHIFT_MASK"] = 32'h000F_0000;
    header_fields["PK_MISS_LIMIT_MASK"] = 32'h0000_00FF;
    header_fields["PK_DISC_LOG_VALID"] = 32'h8000_0000;
    header_fields["PK_DISC_LOG_BIT_MASK"] = 32'h003E_0000;
    header_fields["PK_DISC_LOG_WORD_MASK"] = 32'h0001_FFFF;
    header_fields["PK_DISC_LOG_LEVEL_MASK"] = 32'h0000_003F;
    header_fields["PK_MON_ONU_MASK"] = 32'h0000_00FF;
    header_fields["PK_MON_CAUSE_MASK"] = 32'h0000_0300;
    header_fields["PK_RANGE_ONU_MASK"] = 32'h0000_00FF;
    header_fields["PK_STAT_INDEX_ALLOC_MASK"] = 32'h0000_03FF;
    header_fields["PK_STAT_INDEX_RECEIVED"] = 32'h0001_0000;
    header_fields["PK_STAT_HI_MASK"] = 32'h0000_FFFF;
    header_fields["PK_STAT_CLEAR_ALLOC_MASK"] = 32'h0000_03FF;
    header_fields["PK_STAT_CLEAR_ALL"] = 32'h8000_0000;
    header_fields["PK_STAT_STATUS_SWEEP"] = 32'h0000_0001;
    header_fields["PK_PROF_A_GUARD_MASK"] = 32'h0000_00FF;
    header_fields["PK_PROF_A_PREAMBLE_MASK"] = 32'h0000_FF00;
    header_fields["PK_PROF_A_DELIM_MASK"] = 32'h00FF_0000;
    header_fields["PK_PROF_A_RESET_LEAD_MASK"] = 32'hFF00_0000;
    header_fields["PK_PROF_B_OPEN_LEAD_MASK"] = 32'h0000_00FF;
    header_fields["PK_PROF_B_CLOSE_LAG_MASK"] = 32'h0000_FF00;
    header_fields["PK_PIN_A_OFFSET_MASK"] = 32'h0001_FFFF;
    header_fields["PK_PIN_A_EN"] = 32'h8000_0000;
    header_fields["PK_PIN_B_SIZE_MASK"] = 32'h0001_FFFF;
    header_fields["PK_PIN_B_ALLOC_MASK"] = 32'h3FF0_0000;
    header_fields["PK_TBL_CMD_INDEX_MASK"] = 32'h0000_03FF;
    header_fields["PK_TBL_CMD_TABLE_MASK"] = 32'h0007_0000;
    header_fields["PK_TBL_CMD_WRITE"] = 32'h8000_0000;
    header_fields["PK_SLA_W0_FIXED_MASK"] = 32'h007F_FFFF;
    header_fields["PK_SLA_W1_ASSURED_MASK"] = 32'h007F_FFFF;
    header_fields["PK_SLA_W2_MAXR_MASK"] = 32'h0001_FFFF;
    header_fields["PK_SLA_W2_WEIGHT_MASK"] = 32'hFF00_0000;
    header_fields["PK_SLA_W3_ONU_MASK"] = 32'h0000_00FF;
    header_fields["PK_SLA_W3_EN"] = 32'h8000_0000;
    header_fields["PK_ONU_W0_PRESET_MASK"] = 32'h003F_FFFF;
    header_fields["PK_ONU_W1_MODE_MASK"] = 32'h0000_0003;
    header_fields["PK_ONU_W1_PROFILE_MASK"] = 32'h0000_0030;
    header_fields["PK_ONU_W1_FIRST_MASK"] = 32'h0003_FF00;
    header_fields["PK_ONU_W1_COUNT_MASK"] = 32'h1F00_0000;
    header_fields["PK_ACX_W0_EST_MASK"] = 32'h00FF_FFFF;
    header_fields["PK_ACX_HIST_GRANT_MASK"] = 32'h0001_FFFF;
    header_fields["PK_ACX_HIST_TAG_MASK"] = 32'h000E_0000;
    header_fields["PK_OCX_W0_EQD_MASK"] = 32'h003F_FFFF;
    header_fields["PK_OCX_W0_STATE_MASK"] = 32'h0700_0000;
    header_fields["PK_OCX_W0_HOLD"] = 32'h8000_0000;
    header_fields["PK_OCX_W1_DRIFT_MASK"] = 32'h0000_FFFF;
    header_fields["PK_OCX_W1_MISS_MASK"] = 32'h00FF_0000;
    header_fields["PK_OCX_W1_SAMPLES_MASK"] = 32'hFF00_0000;
  endfunction

  // Value of a define written as a number or as (n << s), or -1.
  function automatic longint header_number(string line, string value);
    int shift_at = text_find(line, "<<", 8);
    int from = (value.len() > 0 && value[0] == "(") ? 1 : 0;
    bit hex = (value.len() > from + 1 && value.substr(from, from + 1) == "0x");
    longint number;
    if (value.len() <= from || value[from] < "0" || value[from] > "9") return -1;
    number = text_number(value, hex ? from + 2 : from, hex);
    if (shift_at < 0) return number;
    while (shift_at + 2 < line.len() && line[shift_at + 2] == " ") shift_at++;
    return number << text_number(line, shift_at + 2, 1'b0);
  endfunction

  function automatic bit text_ends(string s, string tail);
    return s.len() >= tail.len() && s.substr(s.len() - tail.len(), s.len() - 1) == tail;
  endfunction

  // Compares the field masks and single bits of the header with the table above, and every
  // SHIFT define with the lowest bit of its MASK.
  function automatic int header_field_check(string path);
    string lines[$];
    string word;
    string value;
    int checked = 0;
    longint found[string];
    longint shifts[string];

    header_fields_build();
    header_defines(path, lines);
    foreach (lines[l]) begin
      string line = lines[l];
      value = "";
      void'($sscanf(line, "#define %s %s", word, value));
      if (text_find(word, "(") > 0 || text_find(word, "PK_FL_") == 0) continue;
      if (text_ends(word, "_SHIFT")) shifts[word.substr(0, word.len() - 7)] = header_number(line, value);
      else if (text_ends(word, "_MASK") || text_find(line, "(1u <<", 8) > 0) found[word] = header_number(line, value);
    end

    foreach (found[name]) begin
      checked++;
      if (!header_fields.exists(name)) fail($sformatf("register header field %s is not in the testbench table", name));
      else if (found[name] != header_fields[name])
        fail($sformatf("register header gives %s as 0x%08h, the specification 0x%08h", name, found[name],
                       header_fields[name]));
    end
    foreach (header_fields[name])
      if (!found.exists(name)) fail($sformatf("register header has no define for field %s", name));
    foreach (shifts[base]) begin
      string mask_name = {base, "_MASK"};
      checked++;
      if (!found.exists(mask_name)) fail($sformatf("register header has %s_SHIFT without %s", base, mask_name));
      else if (found[mask_name] <= 0 || ((found[mask_name] >> shifts[base]) & 1) == 0 ||
               (shifts[base] > 0 && (found[mask_name] & ((64'd1 << shifts[base]) - 1)) != 0))
        fail($sformatf("register header %s_SHIFT %0d is not the lowest bit of %s", base, shifts[base], mask_name));
    end
    return checked;
  endfunction

  // PHY AND NOTICE INPUTS OF THE REGISTER TESTS
  // These tests drive the measurement, energy and notice inputs themselves. They force the
  // ports so that they override any model connected to them for the rest of the run.
  logic tp_meas_valid = 1'b0;
  logic [16:0] tp_meas_word = '0;
  logic [4:0] tp_meas_bit = '0;
  logic [1:0] tp_energy = '0;
  logic tp_ntc_valid = 1'b0;
  logic [63:0] tp_ntc_data = '0;
  longint tp_ntc_taken = 0;

  task automatic phy_take();
    force phy_meas_valid = tp_meas_valid;
    force phy_meas_word = tp_meas_word;
    force phy_meas_bit = tp_meas_bit;
    force phy_meas_lane = 1'b0;
    force phy_energy = tp_energy;
  endtask

  task automatic notice_take();
    force s_ntc_tvalid = tp_ntc_valid;
    force s_ntc_tdata = tp_ntc_data;
  endtask

  longint tp_pinned_records = 0;

  always @(posedge clk) begin
    if (s_ntc_tvalid && s_ntc_tready) tp_ntc_taken <= tp_ntc_taken + 1;
    if (m_map_tvalid && m_map_tready && m_map_tdata[63:60] == 4'h4) tp_pinned_records <= tp_pinned_records + 1;
  end

  // Energy on lane 0 for the given number of cycles from the next edge on.
  task automatic energy_pulse(int cycles);
    @(posedge clk);
    tp_energy <= 2'b01;
    repeat (cycles) @(posedge clk);
    tp_energy <= 2'b00;
  endtask

  // One delimiter measurement seen at the next edge.
  task automatic meas_pulse(int word, int bit_offset = 0);
    @(posedge clk);
    tp_meas_valid <= 1'b1;
    tp_meas_word <= 17'(word);
    tp_meas_bit <= 5'(bit_offset);
    @(posedge clk);
    tp_meas_valid <= 1'b0;
  endtask

  task automatic reg_write_any(bit [11:0] addr, bit [31:0] data);
    reg_write(addr, data, RESP_OKAY, 1'b0);
  endtask

  task automatic flag_clear_check(int bit_index);
    bit [31:0] value;
    flags_read(value);
    if (!value[bit_index]) begin
      fail($sformatf("flag %s not set before its clearing write", flag_names[bit_index]));
      return;
    end
    reg_write(REG_FLAGS, ~(32'h1 << bit_index) & 32'h0007_FFFF & ~value);
    flags_read(value);
    if (!value[bit_index]) fail($sformatf("flag %s cleared by a write of 0 to its bit", flag_names[bit_index]));
    reg_write(REG_FLAGS, 32'h1 << bit_index);
    flags_read(value);
    if (value[bit_index]) fail($sformatf("flag %s still set after its clearing write", flag_names[bit_index]));
    else note($sformatf("flag %s set and cleared", flag_names[bit_index]));
  endtask
