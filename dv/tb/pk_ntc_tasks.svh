  // PINNED SLOTS
  // As written to the shadow bank, and as active after the test reports the swap.
  int pin_offset[32];
  int pin_size[32];
  int pin_alloc[32];
  bit pin_en[32];
  int act_offset[32];
  int act_size[32];
  int act_alloc[32];
  bit act_en[32];

  task automatic pin_write(int s, int offset, int size, int alloc, bit en = 1'b1);
    reg_write(REG_PIN_BASE + 12'(8 * s), {en, 14'h0, 17'(offset)});
    reg_write(REG_PIN_BASE + 12'(8 * s + 4), {2'b00, 10'(alloc), 3'b000, 17'(size)});
    pin_offset[s] = offset;
    pin_size[s] = size;
    pin_alloc[s] = alloc;
    pin_en[s] = en;
  endtask

  function automatic void pins_clear();
    for (int s = 0; s < 32; s++) begin
      pin_en[s] = 1'b0;
      act_en[s] = 1'b0;
    end
  endfunction

  function automatic void pins_swapped();
    act_offset = pin_offset;
    act_size = pin_size;
    act_alloc = pin_alloc;
    act_en = pin_en;
  endfunction

  function automatic int act_slot(int alloc);
    for (int s = 0; s < 32; s++) if (act_en[s] && act_alloc[s] == alloc) return s;
    return -1;
  endfunction

  function automatic int first_open();
    return tb_frame + ((tb_fcycle < cutoff_now()) ? 2 : 3);
  endfunction

  // NOTICE TALLY
  // A second, simpler reading of the notice rules for tests without commits while notices
  // flow: the words each pinned grant must carry, from the notices accepted in time.
  bit ntc_tally_on = 1'b0;
  int ntc_expect[longint];  // by frame x 32 + slot
  longint ntc_in_time = 0;
  longint ntc_rejected = 0;
  longint ntc_granted_words = 0;
  longint ntc_pinned_grants = 0;
  int ntc_seen[longint];  // pinned words by frame x 1024 + allocation, every delivered map

  function automatic void notice_accepted(bit [63:0] beat);
    int open;
    int d;
    int s;
    longint key;
    if (!ntc_tally_on || NOTICE_EN == 0) return;
    open = first_open();
    d = 16'(beat[31:16] - open[15:0]);
    s = ((beat & NTC_RSVD_MASK) != 0 || beat[11:0] >= 1024) ? -1 : act_slot(beat[11:0]);
    if (s < 0 || d >= 16) begin
      ntc_rejected++;
      return;
    end
    ntc_in_time++;
    key = longint'(open + d) * 32 + s;
    if (!ntc_expect.exists(key)) ntc_expect[key] = 0;
    ntc_expect[key] += beat[48:32];
  endfunction

  function automatic int pinned_words(int t, int alloc);
    longint key = longint'(t) * 1024 + alloc;
    return ntc_seen.exists(key) ? ntc_seen[key] : 0;
  endfunction

  // Every pinned grant of a delivered map, and with the tally on, each against its notices.
  function automatic void notice_map_done(int slot);
    int t = sink.map_frame[slot];
    bit granted[32];
    if (sink.map_aborted[slot]) return;
    for (int s = 0; s < 32; s++) granted[s] = 1'b0;
    for (int g = 0; g < sink.map_ngrant[slot]; g++) begin
      int a = sink.grant_alloc[slot][g];
      int s = act_slot(a);
      longint key = longint'(t) * 32 + s;
      int want;
      if (!sink.grant_pinned[slot][g]) continue;
      ntc_seen[longint'(t)*1024+a] = pinned_words(t, a) + sink.grant_len[slot][g];
      ntc_pinned_grants++;
      ntc_granted_words += sink.grant_len[slot][g];
      if (!ntc_tally_on) continue;
      want = (s >= 0 && ntc_expect.exists(key)) ? ntc_expect[key] : 0;
      if (s >= 0 && want > act_size[s]) want = act_size[s];
      if (s >= 0) granted[s] = 1'b1;
      if (s < 0 || sink.grant_len[slot][g] != want)
        fail($sformatf("map %0d pinned grant of allocation %0d has %0d words, notices in time asked for %0d", t, a,
                       sink.grant_len[slot][g], want));
    end
    if (!ntc_tally_on) return;
    for (int s = 0; s < 32; s++) begin
      longint key = longint'(t) * 32 + s;
      if (!granted[s] && ntc_expect.exists(key) && ntc_expect[key] > 0)
        fail($sformatf("map %0d has no pinned grant for slot %0d, notices in time asked for %0d words", t, s,
                       ntc_expect[key]));
    end
  endfunction

  // FULL-LOAD GENERATOR
  // Targets inside the horizon up to ntc_gen_last, with a few beats that must miss at
  // acceptance. The planned demand of a cell never exceeds its slot, so nothing is truncated.
  // A beat held through a read-out is accepted with the next first open frame, so beats meant
  // to miss the horizon aim one frame further out.
  int unsigned ntc_rng = 1;
  int ntc_gen_last = 0;
  int ntc_gen_bad = 40;  // per mille
  int ntc_gen_plan[longint];
  int ntc_spare_alloc = 1023;  // enabled, owns no slot

  function automatic int unsigned ntc_rnd();
    ntc_rng ^= ntc_rng << 13;
    ntc_rng ^= ntc_rng >> 17;
    ntc_rng ^= ntc_rng << 5;
    return ntc_rng;
  endfunction

  function automatic bit [63:0] notice_generate();
    int open = first_open();
    int r = ntc_rnd() % 1000;
    int s = ntc_rnd() % 32;
    int span = ntc_gen_last - open + 1;
    int target;
    int demand = 0;
    longint key;
    bit [63:0] beat;
    while (!act_en[s]) s = (s + 1) % 32;
    if (r < ntc_gen_bad / 4) return notice_beat(ntc_spare_alloc, open + ntc_rnd() % 16, 1 + ntc_rnd() % 8);
    if (r < ntc_gen_bad / 2) begin
      beat = notice_beat(act_alloc[s], open, 1);
      beat[12+ntc_rnd()%4] = 1'b1;
      return beat;
    end
    if (r < 3 * ntc_gen_bad / 4) return notice_beat(act_alloc[s], open - 1 - ntc_rnd() % 40, 1 + ntc_rnd() % 8);
    if (r < ntc_gen_bad) return notice_beat(act_alloc[s], open + 17 + ntc_rnd() % 1000, 1 + ntc_rnd() % 8);
    if (span > 16) span = 16;
    if (span < 1) return notice_beat(act_alloc[s], open, 0);
    target = open + ntc_rnd() % span;
    key = longint'(target) * 32 + s;
    if (!ntc_gen_plan.exists(key)) ntc_gen_plan[key] = 0;
    if (ntc_rnd() % 4 == 0) demand = 1 + ntc_rnd() % 3;
    if (demand > act_size[s] - ntc_gen_plan[key]) demand = act_size[s] - ntc_gen_plan[key];
    ntc_gen_plan[key] += demand;
    return notice_beat(act_alloc[s], target, demand);
  endfunction

  // COUNTERS
  // Waits until no notice is in flight and the last read-out has been counted.
  task automatic notice_quiet();
    ntc.full_load = 1'b0;
    while (!ntc.idle()) @(posedge clk);
    wait_cycles(16);
    if (tb_fcycle > cutoff_now() - 4000 && tb_fcycle < cutoff_now() + 200) wait_frame_cycle(tb_frame, cutoff_now() + 200);
  endtask

  // Compares every notice counter with the model and prints the misses by cause.
  task automatic notice_counters_check();
    string names[NTC_COUNTERS] = '{"NTC_ACCEPTED", "NTC_LATE", "NTC_HORIZON", "NTC_NO_SLOT", "NTC_REASSIGNED",
                                   "NTC_DISABLED", "NTC_EXPIRED", "NTC_TRUNCATED", "NTC_QW_DROP"};
    bit [31:0] value;
    longint want;
    longint misses = 0;
    notice_quiet();
    $display("counter          design       model");
    for (int i = 0; i < NTC_COUNTERS; i++) begin
      reg_read(REG_NTC_BASE + 12'(4 * i), value);
      want = (i == 0) ? sb.model.ntc.accepted : sb.model.ntc.miss[i-1];
      if (i > 0) misses += want;
      if (want > 32'hFFFF_FFFF) want = 32'hFFFF_FFFF;
      $display("%-14s %8d    %8d", names[i], value, want);
      if (value != want) fail($sformatf("%s reads %0d, the model counts %0d", names[i], value, want));
    end
    counter_read(CNT_NOTICE_MISS, value);
    $display("%-14s %8d    %8d", "NOTICE_MISS", value, misses);
    if (value != misses) fail($sformatf("NOTICE_MISS reads %0d, the model counts %0d misses", value, misses));
    flags_read(value);
    if (value[FL_NOTICE_MISS] != (misses != 0))
      fail($sformatf("NOTICE_MISS flag %0d with %0d misses", value[FL_NOTICE_MISS], misses));
  endtask

  // Checks one counter against a value that the test derives from the specification.
  task automatic notice_counter_expect(int index, longint expected, string name);
    bit [31:0] value;
    reg_read(REG_NTC_BASE + 12'(4 * index), value);
    if (value != expected) fail($sformatf("%s reads %0d, expected %0d", name, value, expected));
  endtask

  // SMALL POPULATION
  // ONUs 0 to 3 on profile 0, each with a saturated allocation 2o and a pinned allocation
  // 2o + 1. Slots 0 to 3 belong to allocations 1, 3, 5 and 7, slot 4 to the saturated
  // allocation 0, and allocation 8 of ONU 4 owns no slot.
  localparam int NTC_SMALL_SIZE = 500;

  task automatic notice_population(output int ready_frame);
    int sf;
    pop.place_onus(sh_teq);
    for (int o = 0; o < 5; o++) onu_write(o, '{pop.eqd_req[o], MODE_PRESET, 0, 2 * o, 2});
    for (int o = 0; o < 5; o++) begin
      sla_set(2 * o, 0, 64 * 200, 100000, 8, o);
      pop.saturate(2 * o);
      sla_set(2 * o + 1, 0, 0, 100000, 0, o);
    end
    pin_write(0, 10000, NTC_SMALL_SIZE, 1);
    pin_write(1, 30000, NTC_SMALL_SIZE, 3);
    pin_write(2, 50000, NTC_SMALL_SIZE, 5);
    pin_write(3, 99000 - 128 - NTC_SMALL_SIZE, NTC_SMALL_SIZE, 7);
    pin_write(4, 70000, 300, 0);
    commit(1'b1, 0, -1, sf);
    pins_swapped();
    ready_frame = service_frame(sf, 5);
  endtask

  // Queues a notice for the given frame cycle and returns its id.
  function automatic int notice_at(int frame, int fcycle, int alloc, int target, int demand);
    return ntc.push(notice_beat(alloc, target, demand), frame_cycle_abs(frame, fcycle));
  endfunction

  task automatic notice_wait(int id);
    while (!ntc.done(id)) @(posedge clk);
  endtask

  function automatic void expect_pinned(int t, int alloc, int words, string what);
    if (pinned_words(t, alloc) != words)
      fail($sformatf("%s: map %0d pins %0d words for allocation %0d, expected %0d", what, t, pinned_words(t, alloc),
                     alloc, words));
  endfunction
