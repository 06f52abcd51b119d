package pk_ref_pkg;

  // TYPES
  localparam int REF_RPT_OK = -1;
  localparam int REF_SWAP_HOLD = 2048;  // cycles from a swap frame's start without a cutoff

  // report drop causes, in the order they are checked
  localparam int REF_DROP_RSVD = 0;
  localparam int REF_DROP_RANGE = 1;
  localparam int REF_DROP_DISABLED = 2;
  localparam int REF_DROP_ONU = 3;
  localparam int REF_DROP_INACTIVE = 4;
  localparam int REF_DROP_TAG = 5;

  // ONU states as in the ONU context
  localparam int REF_OST_OFF = 0;
  localparam int REF_OST_UNRANGED = 1;
  localparam int REF_OST_EQD_PEND = 2;
  localparam int REF_OST_SERVICE = 3;
  localparam int REF_OST_SUSPENDED = 4;
  localparam int REF_OST_FAILED = 5;

  typedef enum int {
    STB_RESET = 0,
    STB_OPEN  = 1,
    STB_CLOSE = 2
  } ref_strobe_kind_e;

  typedef struct {
    ref_strobe_kind_e kind;
    int unsigned      frame;     // frame of the burst
    int               word;      // may lie outside 0 to 99,999
    bit [1:0]         profile;
    longint           cycle;
    bit               lane;
  } ref_strobe_t;

  typedef struct {
    longint unsigned rpt_accepted;
    longint unsigned rpt_drop[6];
    longint unsigned stale;
    longint unsigned dba_cut;
    longint unsigned swaps;
    longint unsigned refused;
  } ref_counters_t;

  typedef struct {
    int        onu;
    bit [21:0] eqd;
    int        seq;
    bit        ranging;   // a ranging result, queued ahead of the others
  } ref_eqd_update_t;

  // notice fates, in counter order from NTC_LATE
  localparam int REF_NTC_DISCARDED = -2;  // min build
  localparam int REF_NTC_STORED = -1;
  localparam int REF_NTC_LATE = 0;
  localparam int REF_NTC_HORIZON = 1;
  localparam int REF_NTC_NO_SLOT = 2;
  localparam int REF_NTC_REASSIGNED = 3;
  localparam int REF_NTC_DISABLED = 4;
  localparam int REF_NTC_EXPIRED = 5;
  localparam int REF_NTC_TRUNCATED = 6;
  localparam int REF_NTC_QW_DROP = 7;
  localparam int REF_NTC_CAUSES = 8;
  localparam bit [63:0] REF_NTC_RSVD = 64'hFFFE_0000_0000_F000;

  typedef struct {
    longint unsigned accepted;
    longint unsigned miss[REF_NTC_CAUSES];
  } ref_ntc_counts_t;

  typedef struct {
    int slot;
    int alloc;
    int onu;
    int profile;
    int start;   // burst start, the slot OFFSET
    int length;  // overhead plus words
    int words;
  } ref_pin_t;

  // a burst or a pinned burst of the map being built
  typedef struct {
    int start;
    int length;
    int onu;
    int profile;
    bit pinned;
    int alloc[$];
    int words[$];
  } ref_burst_t;

  // An expected burst of the arrival monitor, in words counted as frame x 100,000 + word.
  typedef struct {
    bit     window;
    int     onu;
    longint r;
    longint o;
    longint c;
    longint d;
    longint l;
    longint miss_cycle;
    bit     taken;
    bit     decided;
  } ref_expected_t;

  class ref_map;
    int unsigned     frame;
    bit [63:0]       beats[$];   // header to trailer
    ref_strobe_t     strobes[$]; // in burst order
    ref_eqd_update_t updates[$];
    longint          abort_cycle;  // cycle holding the abort point
    ref_expected_t   expected[$];  // bursts and windows for the arrival monitor
  endclass

  // MODEL
  class pk_ref_model;
    ref_map        maps[$];      // planned, neither delivered nor aborted
    ref_counters_t count;
    int            errors;       // calls out of order or against the rules
    int            refuse_reason;
    int            refuse_index;

    // configuration, mirrored only for accesses answered OKAY
    extern function void ref_reset();
    extern function void ref_write_sla(int idx, bit [127:0] entry);
    extern function void ref_write_onu(int idx, bit [63:0] entry);
    extern function void ref_set_profile(int p, bit [31:0] a, bit [31:0] b);
    extern function void ref_write_reg(bit [11:0] addr, bit [31:0] data);  // any offset
    extern function void ref_commit();  // passed commit, swaps at the next multiple of 8
    extern function bit ref_commit_pending();
    extern function void ref_check(output int reason, output int index);  // shadow bank

    // time, called in time order with absolute clk cycles
    extern function void ref_frame_start(int unsigned frame, longint cycle, int phase);  // A, B, C
    extern function void ref_slip();
    // First alignment of a free run that the model planned. The planned frames stay and take
    // the times of the new count, so it is called after ref_frame_start of the aligned frame.
    extern function void ref_retime();

    // traffic
    // A report is applied in the frame of its acceptance. One accepted from
    // CUTOFF on is held until ref_run of that frame, which must therefore be
    // called in the cutoff cycle before the reports of that cycle.
    extern function int ref_report(bit [63:0] beat, int unsigned frame, int unsigned fcycle);
    extern function ref_map ref_run(int unsigned n);  // plans frame n + 2
    // The cutoff of frame n in the given cycle. Its run starts at once unless the run before
    // it may still be in progress, and then the cutoff is kept (see KEPT CUTOFF).
    extern function void ref_cutoff_at(int unsigned n, longint cycle);
    // A map header for frame t on the port, which shows that the run planning t has ended.
    extern function void ref_map_header(int unsigned t);
    // An accepted notice beat, with the frame and frame cycle of its acceptance.
    extern function int ref_notice(bit [63:0] beat, int unsigned frame, int unsigned fcycle);
    extern function void ref_map_delivered(int unsigned t);
    extern function void ref_map_aborted(int unsigned t);

    // read back
    extern function bit [127:0] ref_alloc_ctx(int a);
    extern function bit [63:0] ref_onu_ctx(int o);
    extern function int unsigned ref_cutoff();
    // Frame cycle of this frame's cutoff, later than CUTOFF while the swap hold lasts.
    extern function int unsigned ref_cutoff_cycle();
    extern function longint unsigned ref_share();
    extern function int ref_start_onu();
    extern function void ref_word_cycle(int unsigned frame, int word, output longint cycle,
                                        output bit lane);

    // TABLES
    bit [127:0] sla_shadow[1024];
    bit [127:0] sla_active[1024];
    bit [63:0] onu_shadow[256];
    bit [63:0] onu_active[256];
    bit [31:0] reg_shadow[1024];  // 0x080 to 0x2FC by word address
    bit [31:0] reg_active[1024];
    bit [31:0] staging[4];
    bit commit_pending;

    // ALLOCATION AND ONU CONTEXT
    bit [23:0] est[1024];
    bit [15:0] last_report[1024];
    bit [15:0] last_grant[1024];
    bit [16:0] hist_grant[1024][3];
    bit [2:0] hist_tag[1024][3];
    int unsigned hist_frame[1024][3];  // whole frame number of each entry
    bit hist_live[1024][3];  // cleared when a swap drops the entry
    bit [5:0] fixed_credit[1024];
    bit [22:0] assured_credit[1024];
    bit [24:0] deficit[1024];
    int onu_state[256];
    bit [21:0] onu_eqd[256];
    int onu_seq[256];  // sequence of the newest EqD update
    ref_eqd_update_t eqd_queue[$];
    int eqd_seq;

    // DBA STATE
    int start_onu;
    longint unsigned share_prev;

    // TIME
    bit aligned;
    int unsigned cur_frame;
    longint cur_cycle0;
    int cur_phase;
    bit run_done;
    bit swap_frame;  // the banks were swapped at the start of this frame
    longint hold_end;  // first cycle after the swap hold, kept across realigns
    bit [63:0] held_reports[$];
    int held_after;  // held reports at the end of the queue that come after the next cutoff

    // KEPT CUTOFF
    // A cutoff that comes while a run is in progress waits for it, and a newer cutoff that
    // comes before that run ends replaces it. A run is taken to last at least run_min and at
    // most run_max cycles from its start. Both are 0 unless a test sets them, so every run
    // then starts and ends at its own cutoff.
    int run_min;
    int run_max;
    longint run_first;  // earliest start of the last run started
    longint run_last;   // latest start
    bit kept;
    int unsigned kept_frame;
    bit kept_discarded;  // a slip came after it, so its map is never sent
    longint unsigned kept_swaps;  // swaps up to its cutoff
    bit swap_dropped[1024];  // the last swap dropped the allocation's history
    bit kept_enable[256];  // grant-enable vector latched at its cutoff
    bit cut_enable[256];   // the same for the run being planned
    bit [127:0] kept_sla[1024];  // active tables latched at its cutoff
    bit [63:0] kept_onu[256];
    bit [31:0] kept_reg[1024];
    ref_pin_t kept_found[$];  // its read-out, before the quiet windows
    longint unsigned kept_dropped;  // cutoffs replaced by a newer one

    // NOTICE STORE
    bit notice_en;
    bit [16:0] ntc_demand[16][32];
    bit [9:0] ntc_alloc[16][32];
    bit [4:0] ntc_tag[16][32];
    ref_ntc_counts_t ntc;
    ref_pin_t pins[$];  // pinned grants kept for the run
    int pin_words[1024];

    // Quiet windows of the frame being planned, as start and length.
    int quiet_start[$];
    int quiet_length[$];

    // RUN STATE
    int cap;
    int recs;
    bit opened[256];
    int tot[1024];
    int cut_rank;
    int sweep_rank[256];

    // WINDOWS, EQD AND MONITOR
    extern function void vr_reset();
    extern function void ref_measure(int word, int bits, longint cycle);
    extern function void ref_energy(bit [1:0] energy, longint cycle);
    extern function void ref_tick(longint cycle);
    extern function int ref_quiet_words(int unsigned t);
    extern function void cycle_words(longint cycle, output longint lane0, output longint lane1,
                                     output bit two);
    extern function longint word_pos(int unsigned frame, int word);
    extern function void window_decide(int unsigned n);
    extern function bit window_place(int len, int ew, int b, int qw, output int w, output bit two);
    extern function void window_result();
    extern function void window_cancel();
    // A DISC_LOG read made while no window is outstanding, which pops the oldest entry.
    extern function bit [31:0] ref_disc_log_read();
    extern function void queue_ranging(int o, bit [21:0] value, int seq);
    extern function void drift_sample(int o, int err);
    extern function void suspend(int o, int cause);
    extern function void add_expected(ref_map m, int kind, int onu, int unsigned t, int r, int o,
                                      int c, int d, int l);
    extern function longint miss_cycle_at(int unsigned t, int c);
    extern function void map_times(ref_map m);

    // window state
    bit win_out;            // a window is outstanding
    bit win_disc;
    int win_onu;
    int unsigned win_t;     // frame of its opening word W
    int win_w;
    int win_len;
    int win_ew;
    int win_resp;
    int win_g0pre0;
    bit win_two;
    bit win_armed;          // its last word is planned, so the result time is known
    longint win_result_cycle;
    int win_inside;
    longint win_first_pos;  // word position of the first measurement inside
    int win_first_bit;
    int range_last_onu;
    int retry_onu;
    int attempts[256];
    bit disc_pending;
    int disc_count;
    int qw_start[int unsigned];   // quiet part of a frame
    int qw_len[int unsigned];
    bit [63:0] win_record[int unsigned];      // window record of a frame's map
    ref_strobe_t win_strobes[int unsigned][$];
    int disc_log_word[$];
    int disc_log_bit[$];

    // monitor state
    ref_expected_t mon_exp[$];
    bit [15:0] drift_sum[256];
    int drift_count[256];
    bit drift_hold[256];
    int miss_run[256];
    int release_at[int unsigned][$];
    int imm_drift_window;
    int imm_drift_thresh;
    int imm_miss_limit;
    int mon_onu_reg;
    int range_onu_reg;
    longint unsigned n_ranged;
    longint unsigned n_range_fail;
    longint unsigned n_disc_ovf;
    longint unsigned n_unmatched;
    longint unsigned n_missing;
    longint unsigned n_suspend;
    longint unsigned n_rogue;
    longint unsigned n_corrections;
    longint unsigned n_windows;
    longint unsigned n_cancelled;
    int rogue_frame_count[int unsigned];
    longint mon_next_tick;
    int last_err[256];       // last arrival error in bits, for the tests
    int corrections[256];
    int max_abs_err[256];

    extern function void swap_banks();
    extern function void apply_report(bit [63:0] beat);
    extern function void queue_update(int o, bit [21:0] value, int seq);
    extern function void withdraw_update(int o);
    extern function int take(int o, int a, int want);
    extern function int ntc_slot(int alloc);
    extern function void ntc_readout(int unsigned t, output ref_pin_t found[$]);
    extern function void ntc_place(ref_pin_t found[$]);
    extern function void cutoff_taken(int unsigned n, output ref_pin_t found[$]);
    extern function ref_map run_frame(int unsigned n, ref_pin_t found[$], bit queued);
    extern function void apply_held(int keep);
    extern function void kept_start(int keep);
    extern function void kept_drop(int keep);
    extern function void ntc_capacity();
    extern function void pack(ref_map m, int unsigned t, int sweep[$], int allocs[256][$]);
    extern function void emit_burst(ref_map m, ref_burst_t b);
    extern function int ovh(int o);
    extern function bit [31:0] glob(int addr);
    extern function bit [31:0] shadow_bits(bit [11:0] addr);
    extern function bit [7:0] prof_field(int p, int lsb);
    extern function bit [7:0] shadow_prof_field(int p, int lsb);

    function new();
      notice_en = 1;
      run_min = 0;
      run_max = 0;
      ref_reset();
    endfunction
  endclass

  // CRC-32
  function automatic bit [31:0] ref_crc32_byte(bit [31:0] crc, bit [7:0] data);
    for (int b = 0; b < 8; b++) begin
      if (crc[0] ^ data[b]) crc = (crc >> 1) ^ 32'hEDB8_8320;
      else crc = crc >> 1;
    end
    return crc;
  endfunction

  function automatic bit [31:0] ref_crc32(bit [63:0] beats[$]);
    bit [31:0] crc = 32'hFFFF_FFFF;
    foreach (beats[i]) for (int k = 0; k < 8; k++) crc = ref_crc32_byte(crc, beats[i][8*k+:8]);
    return ~crc;
  endfunction

  function automatic longint floor_div3(longint x);
    if (x >= 0) return x / 3;
    return -((-x + 2) / 3);
  endfunction

  function automatic bit [63:0] ref_record(bit [3:0] kind, int onu, int field, int start, int len);
    bit [63:0] r = '0;
    r[63:60] = kind;
    r[59:52] = onu[7:0];
    if (kind == 4'h3) r[51:50] = field[1:0];
    else r[49:40] = field[9:0];
    r[33:17] = start[16:0];
    r[16:0] = len[16:0];
    return r;
  endfunction

  // STATISTICS
  // A counter adds the words of one grant and stays at its largest value once it gets there.
  localparam longint unsigned REF_STAT_MAX = 64'hFFFF_FFFF_FFFF;

  function automatic longint unsigned ref_stat_add(longint unsigned count, longint unsigned words);
    return (count + words > REF_STAT_MAX) ? REF_STAT_MAX : count + words;
  endfunction

  // RESET AND CONFIGURATION
  function void pk_ref_model::ref_reset();
    foreach (sla_shadow[i]) begin
      sla_shadow[i] = '0;
      sla_active[i] = '0;
      est[i] = '0;
      last_report[i] = '0;
      last_grant[i] = '0;
      for (int h = 0; h < 3; h++) begin
        hist_grant[i][h] = '0;
        hist_tag[i][h] = '0;
        hist_frame[i][h] = 0;
        hist_live[i][h] = 0;
      end
      fixed_credit[i] = '0;
      assured_credit[i] = '0;
      deficit[i] = '0;
    end
    foreach (onu_shadow[i]) begin
      onu_shadow[i] = '0;
      onu_active[i] = '0;
      onu_state[i] = REF_OST_OFF;
      onu_eqd[i] = '0;
      onu_seq[i] = 0;
    end
    foreach (reg_shadow[i]) reg_shadow[i] = '0;
    reg_shadow['h080 >> 2] = 50000;
    reg_shadow['h084 >> 2] = 60000;
    reg_shadow['h088 >> 2] = 32'h0008_1008;
    reg_shadow['h08C >> 2] = 64;
    reg_shadow['h094 >> 2] = 10000;
    reg_shadow['h098 >> 2] = 2000;
    reg_shadow['h09C >> 2] = 1600000;
    reg_shadow['h0AC >> 2] = 3;
    for (int p = 0; p < 4; p++) begin
      reg_shadow[('h100 >> 2) + 2 * p] = {8'd80, 8'd32, 8'd64, 8'd32};
      reg_shadow[('h104 >> 2) + 2 * p] = {16'd0, 8'd40, 8'd8};
    end
    reg_active = reg_shadow;
    staging = '{default: '0};
    commit_pending = 0;
    eqd_queue.delete();
    eqd_seq = 0;
    start_onu = 0;
    share_prev = 0;
    aligned = 0;
    swap_frame = 0;
    hold_end = 0;
    cur_frame = 0;
    cur_cycle0 = 0;
    cur_phase = 0;
    run_done = 0;
    held_reports.delete();
    held_after = 0;
    run_first = -1_000_000_000;
    run_last = -1_000_000_000;
    kept = 0;
    kept_discarded = 0;
    kept_found.delete();
    kept_dropped = 0;
    maps.delete();
    count = '{default: 0};
    for (int f = 0; f < 16; f++)
      for (int k = 0; k < 32; k++) begin
        ntc_demand[f][k] = '0;
        ntc_alloc[f][k] = '0;
        ntc_tag[f][k] = '0;
      end
    ntc = '{default: 0};
    pins.delete();
    quiet_start.delete();
    quiet_length.delete();
    errors = 0;
    refuse_reason = 0;
    refuse_index = 0;
    vr_reset();
  endfunction

  function void pk_ref_model::ref_write_sla(int idx, bit [127:0] entry);
    if (commit_pending) begin
      $display("pk_ref: SLA shadow write %0d while a commit is pending", idx);
      errors++;
      return;
    end
    sla_shadow[idx] = entry;
  endfunction

  function void pk_ref_model::ref_write_onu(int idx, bit [63:0] entry);
    if (commit_pending) begin
      $display("pk_ref: ONU shadow write %0d while a commit is pending", idx);
      errors++;
      return;
    end
    onu_shadow[idx] = entry;
  endfunction

  function void pk_ref_model::ref_set_profile(int p, bit [31:0] a, bit [31:0] b);
    ref_write_reg(12'h100 + 12'(8 * p), a);
    ref_write_reg(12'h104 + 12'(8 * p), b);
  endfunction

  // Bits that a shadow register keeps, by byte offset. Every other bit reads 0.
  function bit [31:0] pk_ref_model::shadow_bits(bit [11:0] addr);
    case (addr)
      12'h080, 12'h084, 12'h090, 12'h094, 12'h0A8: return 32'h0001_FFFF;
      12'h088: return 32'hFFFF_FFFF;
      12'h08C: return 32'h0000_00FF;
      12'h098, 12'h0A0, 12'h0A4: return 32'h0000_FFFF;
      12'h09C: return 32'h003F_FFFF;
      12'h0AC: return 32'h0000_000F;
      default: ;
    endcase
    if (addr[11:8] == 4'h1) return addr[2] ? 32'h0000_FFFF : 32'hFFFF_FFFF;
    return addr[2] ? 32'h3FF1_FFFF : 32'h8001_FFFF;
  endfunction

  function void pk_ref_model::ref_write_reg(bit [11:0] addr, bit [31:0] data);
    // The block decodes word addresses, so an unaligned access reaches the register of its word.
    addr[1:0] = 2'b00;
    if (addr == 12'h010) begin
      if (data[0] && !commit_pending) begin
        int reason, index;
        ref_check(reason, index);
        if (reason == 0) ref_commit();
        else begin
          refuse_reason = reason;
          refuse_index = index;
          count.refused++;
        end
      end
    end else if (addr == 12'h0B0) begin
      if (data[0]) disc_pending = 1;
    end else if (addr == 12'h0B4) begin
      imm_drift_window = data[15:0];
    end else if (addr == 12'h0B8) begin
      imm_drift_thresh = data[19:0];
    end else if (addr == 12'h0BC) begin
      imm_miss_limit = data[7:0];
    end else if ((addr >= 12'h080 && addr <= 12'h0AC) || (addr >= 12'h100 && addr <= 12'h11C) ||
                 (addr >= 12'h200 && addr <= 12'h2FC)) begin
      if (commit_pending) begin
        $display("pk_ref: shadow write 0x%03h while a commit is pending", addr);
        errors++;
        return;
      end
      reg_shadow[addr >> 2] = data & shadow_bits(addr);
    end else if (addr >= 12'h310 && addr <= 12'h31C) begin
      staging[addr[3:2]] = data;
    end else if (addr == 12'h300 && data[31]) begin
      case (data[18:16])
        3'd0: ref_write_sla(data[9:0], {staging[3], staging[2], staging[1], staging[0]});
        3'd1: if (data[9:0] < 256) ref_write_onu(data[9:0], {staging[1], staging[0]});
        default: ;
      endcase
    end else if (addr == 12'h300) begin
      // A read command loads the staging registers as the block does, so a write command
      // that follows without staging writes stores the entry read. Context reads give the
      // model's own view of the context.
      bit [127:0] entry;
      bit hit;
      hit = 1;
      case (data[18:16])
        3'd0: entry = sla_shadow[data[9:0]];
        3'd1: entry = {64'd0, onu_shadow[data[7:0]]};
        3'd2: entry = sla_active[data[9:0]];
        3'd3: entry = {64'd0, onu_active[data[7:0]]};
        3'd4: entry = ref_alloc_ctx(data[9:0]);
        3'd5: entry = {64'd0, ref_onu_ctx(data[7:0])};
        default: hit = 0;
      endcase
      if (data[18:16] inside {3'd1, 3'd3, 3'd5} && data[9:8] != 2'b00) hit = 0;
      if (hit) staging = '{entry[31:0], entry[63:32], entry[95:64], entry[127:96]};
    end
  endfunction

  function void pk_ref_model::ref_commit();
    commit_pending = 1;
  endfunction

  // COMMIT CHECK
  function bit [7:0] pk_ref_model::shadow_prof_field(int p, int lsb);
    bit [63:0] both = {reg_shadow[('h104 >> 2) + 2 * p], reg_shadow[('h100 >> 2) + 2 * p]};
    return both[lsb+:8];
  endfunction

  function void pk_ref_model::ref_check(output int reason, output int index);
    int prof_ovh[4];
    int ovh_max = 0;
    int pins[$];
    int pin_start[32];
    int pin_end[32];
    int lead[3][4];  // RESET_LEAD, OPEN_LEAD, CLOSE_LAG
    int min_delim = 255, min_front = 510, spread;
    bit [31:0] poll = reg_shadow['h088 >> 2];
    longint cutoff = reg_shadow['h080 >> 2] & 32'h1FFFF;
    longint deadline = reg_shadow['h084 >> 2] & 32'h1FFFF;
    longint abort_lead = (reg_shadow['h094 >> 2] & 32'h1FFFF) + (reg_shadow['h098 >> 2] & 32'hFFFF);
    longint admission = 0;
    int records = 0;
    bit carries[256];
    reason = 0;
    index = 0;

    for (int p = 0; p < 4; p++) begin
      prof_ovh[p] = shadow_prof_field(p, 0) + shadow_prof_field(p, 8) + shadow_prof_field(p, 16);
      if (prof_ovh[p] > ovh_max) ovh_max = prof_ovh[p];
      if (shadow_prof_field(p, 16) < min_delim) min_delim = shadow_prof_field(p, 16);
      if (shadow_prof_field(p, 0) + shadow_prof_field(p, 8) < min_front)
        min_front = shadow_prof_field(p, 0) + shadow_prof_field(p, 8);
      lead[0][p] = shadow_prof_field(p, 24);
      lead[1][p] = shadow_prof_field(p, 32);
      lead[2][p] = shadow_prof_field(p, 40);
    end
    for (int slot = 0; slot < 32; slot++) begin
      bit [31:0] a = reg_shadow[('h200 >> 2) + 2 * slot];
      bit [31:0] b = reg_shadow[('h204 >> 2) + 2 * slot];
      int alloc = b[29:20];
      int onu = sla_shadow[alloc][103:96];
      if (!a[31]) continue;
      pins.push_back(slot);
      pin_start[slot] = a[16:0];
      pin_end[slot] = a[16:0] + prof_ovh[onu_shadow[onu][37:36]] + b[16:0];
    end

    // MODE
    for (int o = 0; o < 256; o++)
      if (onu_shadow[o][33:32] == 2'd3) begin
        reason = 10;
        index = o;
        return;
      end

    // ALLOC_RANGE, the lowest ONU that breaks the limits or whose block overlaps another one
    for (int o = 0; o < 256; o++) begin
      int first = onu_shadow[o][49:40];
      int cnt = onu_shadow[o][60:56];
      bit bad = 0;
      if (onu_shadow[o][33:32] == 0) continue;
      if (cnt > 16 || first + cnt > 1024) bad = 1;
      else if (cnt != 0)
        for (int q = 0; q < 256; q++) begin
          int q_first = onu_shadow[q][49:40];
          int q_cnt = onu_shadow[q][60:56];
          if (q == o || onu_shadow[q][33:32] == 0 || q_cnt == 0 || q_cnt > 16 ||
              q_first + q_cnt > 1024)
            continue;
          if (first < q_first + q_cnt && q_first < first + cnt) bad = 1;
        end
      if (bad) begin
        reason = 1;
        index = o;
        return;
      end
    end

    // ALLOC_ONU
    for (int a = 0; a < 1024; a++) begin
      int o = sla_shadow[a][103:96];
      int first = onu_shadow[o][49:40];
      int cnt = onu_shadow[o][60:56];
      if (!sla_shadow[a][127]) continue;
      if (onu_shadow[o][33:32] == 0 || a < first || a >= first + cnt) begin
        reason = 2;
        index = a;
        return;
      end
    end

    // RATE
    for (int a = 0; a < 1024; a++) begin
      longint rate = longint'(sla_shadow[a][22:0]) + sla_shadow[a][54:32];
      if (!sla_shadow[a][127]) continue;
      if (rate > 64 * longint'(sla_shadow[a][80:64])) begin
        reason = 3;
        index = a;
        return;
      end
    end

    // PROFILE, every overhead before any spread
    // A spread names the lowest profile whose RESET_LEAD, OPEN_LEAD or CLOSE_LAG lies more
    // than M - 1 above the same field of another profile.
    for (int p = 0; p < 4; p++)
      if (prof_ovh[p] < 4) begin
        reason = 6;
        index = p;
        return;
      end
    for (int p = 0; p < 4; p++) begin
      spread = 0;
      for (int k = 0; k < 3; k++)
        for (int q = 0; q < 4; q++)
          if (lead[k][p] - lead[k][q] > spread) spread = lead[k][p] - lead[k][q];
      if (spread > min_delim + min_front - 1) begin
        reason = 6;
        index = p;
        return;
      end
    end

    // MONITOR
    begin
      int shortest = min_delim + min_front + 1;
      int reset_max = 0, open_min = 255, open_max = 0, close_max = 0;
      for (int p = 0; p < 4; p++) begin
        reset_max = (lead[0][p] > reset_max) ? lead[0][p] : reset_max;
        open_min = (lead[1][p] < open_min) ? lead[1][p] : open_min;
        open_max = (lead[1][p] > open_max) ? lead[1][p] : open_max;
        close_max = (lead[2][p] > close_max) ? lead[2][p] : close_max;
      end
      if (reset_max - open_min + 32 > 16 * shortest || open_max + close_max + 400 > 40 * shortest ||
          shadow_prof_field(0, 40) < shadow_prof_field(0, 16) + 8) begin
        reason = 12;
        return;
      end
    end

    // PIN_FRAME
    foreach (pins[i]) begin
      bit [31:0] b = reg_shadow[('h204 >> 2) + 2 * pins[i]];
      if (pin_end[pins[i]] > 100000 || !sla_shadow[b[29:20]][127]) begin
        reason = 5;
        index = pins[i];
        return;
      end
    end

    // PIN_OVERLAP, the first burst in OFFSET order (then slot order) that overlaps one before it
    begin
      int order[$] = pins;
      order.sort(k) with (pin_start[k] * 32 + k);
      foreach (order[i])
        for (int j = 0; j < i; j++)
          if (pin_start[order[i]] < pin_end[order[j]]) begin
            reason = 4;
            index = order[i];
            return;
          end
    end

    // TIMELINE, with ABORT_LEAD doubled to keep 1.5 x DEADLINE whole
    // The span counts from the later of CUTOFF and the swap hold, where a swap frame's run starts.
    if (deadline < ((cutoff > REF_SWAP_HOLD) ? cutoff : REF_SWAP_HOLD) + 6000 || deadline > 64000 ||
        abort_lead < 1280 ||
        2 * abort_lead > 400000 - 3 * deadline - 2) begin
      reason = 7;
      return;
    end

    // ADMISSION AND RECORDS
    for (int a = 0; a < 1024; a++) begin
      int o = sla_shadow[a][103:96];
      longint rate = longint'(sla_shadow[a][22:0]) + sla_shadow[a][54:32];
      if (!sla_shadow[a][127] || onu_shadow[o][33:32] == 0) continue;
      admission += (rate + 63) / 64;
      if (rate > 0) begin
        carries[o] = 1;
        records++;
      end
    end
    for (int o = 0; o < 256; o++) if (carries[o]) admission += prof_ovh[onu_shadow[o][37:36]];
    foreach (pins[i]) admission += pin_end[pins[i]] - pin_start[pins[i]];
    admission += (pins.size() + 1) * ovh_max;
    admission += reg_shadow['h090 >> 2] & 32'h1FFFF;
    admission += longint'(poll[15:8]) * (poll[31:16] + ovh_max);
    if (admission > 100000) begin
      reason = 8;
      return;
    end
    records += 2 * pins.size() + 1 + poll[15:8];
    if (records > 512) begin
      reason = 9;
      return;
    end

    // RANGE_FIT, a ranging window must fit when an ONU is in MODE 1
    for (int o = 0; o < 256; o++)
      if (onu_shadow[o][33:32] == 2'd1) begin
        int qw = reg_shadow['h090 >> 2] & 32'h1FFFF;
        int ew = ((reg_shadow['h09C >> 2] & 32'h3F_FFFF) + 31) / 32;
        int b = prof_ovh[0] + 8;
        int len = ew + (reg_shadow['h0A0 >> 2] & 32'hFFFF) + b;
        int w;
        bit two;
        if (!window_place(len, ew, b, qw, w, two)) begin
          reason = 11;
          index = o;
        end
        return;
      end
  endfunction

  function bit pk_ref_model::ref_commit_pending();
    return commit_pending;
  endfunction

  function bit [31:0] pk_ref_model::glob(int addr);
    return reg_active[addr >> 2];
  endfunction

  function bit [7:0] pk_ref_model::prof_field(int p, int lsb);
    bit [63:0] both = {reg_active[('h104 >> 2) + 2 * p], reg_active[('h100 >> 2) + 2 * p]};
    return both[lsb+:8];
  endfunction

  function int pk_ref_model::ovh(int o);
    int p = onu_active[o][37:36];
    return prof_field(p, 0) + prof_field(p, 8) + prof_field(p, 16);
  endfunction

  function int unsigned pk_ref_model::ref_cutoff();
    return glob('h080) & 32'h1FFFF;
  endfunction

  function int unsigned pk_ref_model::ref_cutoff_cycle();
    int unsigned cutoff = ref_cutoff();
    longint hold = hold_end - cur_cycle0;
    return (hold > longint'(cutoff)) ? int'(hold) : cutoff;
  endfunction

  function longint unsigned pk_ref_model::ref_share();
    return share_prev;
  endfunction

  function int pk_ref_model::ref_start_onu();
    return start_onu;
  endfunction

  // SWAP AND ONU STATE
  function void pk_ref_model::queue_update(int o, bit [21:0] value, int seq);
    foreach (eqd_queue[i]) begin
      if (eqd_queue[i].onu == o) begin
        eqd_queue[i].eqd = value;
        eqd_queue[i].seq = seq;
        return;
      end
    end
    eqd_queue.push_back('{onu: o, eqd: value, seq: seq, ranging: 0});
  endfunction

  function void pk_ref_model::withdraw_update(int o);
    foreach (eqd_queue[i]) begin
      if (eqd_queue[i].onu == o) begin
        eqd_queue.delete(i);
        return;
      end
    end
  endfunction

  function void pk_ref_model::swap_banks();
    // An allocation keeps its history only when it stays enabled on the same ONU and that
    // ONU keeps FIRST and COUNT. A dropped entry keeps its grant and tag for the read-back,
    // as in the allocation context.
    foreach (hist_live[a]) begin
      int old_onu = sla_active[a][103:96];
      int new_onu = sla_shadow[a][103:96];
      bit keep = sla_active[a][127] && sla_shadow[a][127] && old_onu == new_onu &&
                 onu_active[old_onu][49:40] == onu_shadow[new_onu][49:40] &&
                 onu_active[old_onu][60:56] == onu_shadow[new_onu][60:56];
      if (!keep) for (int h = 0; h < 3; h++) hist_live[a][h] = 0;
      swap_dropped[a] = !keep;
    end

    if (win_out && !win_disc && onu_active[win_onu] != onu_shadow[win_onu]) window_cancel();
    for (int o = 0; o < 256; o++) begin
      bit [1:0] old_mode = onu_active[o][33:32];
      bit [1:0] new_mode = onu_shadow[o][33:32];
      bit [21:0] old_preset = onu_active[o][21:0];
      bit [21:0] new_preset = onu_shadow[o][21:0];
      if (new_mode != old_mode && new_mode <= 2'd1) withdraw_update(o);
      if (new_mode == 2'd2) begin
        if (old_mode != 2'd2 || old_preset != new_preset) begin
          onu_state[o] = REF_OST_EQD_PEND;
          onu_eqd[o] = new_preset;
          eqd_seq++;
          onu_seq[o] = eqd_seq;
          queue_update(o, new_preset, eqd_seq);
        end
      end else if (new_mode == 2'd1) begin
        if (old_mode != 2'd1 || onu_active[o] != onu_shadow[o]) begin
          if (old_mode != 2'd1 || onu_state[o] == REF_OST_FAILED) onu_state[o] = REF_OST_UNRANGED;
          attempts[o] = 0;
          if (retry_onu == o) retry_onu = -1;
        end
      end else begin
        onu_state[o] = REF_OST_OFF;
      end
    end
    sla_active = sla_shadow;
    onu_active = onu_shadow;
    reg_active = reg_shadow;
    commit_pending = 0;
    count.swaps++;
  endfunction

  // TIME
  function void pk_ref_model::ref_frame_start(int unsigned frame, longint cycle, int phase);
    if (aligned && !run_done) begin
      $display("pk_ref: frame %0d ended without a run", cur_frame);
      errors++;
    end
    if (held_reports.size() != 0 && !kept) begin
      $display("pk_ref: %0d held reports of frame %0d never applied", held_reports.size(),
               cur_frame);
      errors++;
      held_reports.delete();
    end
    held_after = 0;
    aligned = 1;
    cur_frame = frame;
    cur_cycle0 = cycle;
    cur_phase = phase;
    run_done = 0;
    if (release_at.exists(frame)) begin
      foreach (release_at[frame][i]) begin
        int o = release_at[frame][i];
        drift_hold[o] = 0;
        drift_sum[o] = 0;
        drift_count[o] = 0;
      end
      release_at.delete(frame);
    end
    // A frame that a realign enters during the hold keeps the hold of the swap frame.
    swap_frame = frame % 8 == 0 && commit_pending;
    if (swap_frame) begin
      swap_banks();
      hold_end = cycle + REF_SWAP_HOLD;
    end
  endfunction

  function void pk_ref_model::ref_slip();
    while (maps.size() != 0) ref_map_aborted(maps[0].frame);
    if (kept) kept_discarded = 1;
    if (win_out) window_cancel();
    mon_exp.delete();
    aligned = 0;
  endfunction

  function void pk_ref_model::ref_retime();
    if (win_out) begin
      $display("pk_ref: window outstanding at a first alignment, which is not modelled");
      errors++;
    end
    foreach (maps[i]) begin
      map_times(maps[i]);
      foreach (maps[i].expected[k]) begin
        longint c = maps[i].expected[k].c;
        maps[i].expected[k].miss_cycle = miss_cycle_at(int'(c / 100000), int'(c % 100000));
      end
    end
    foreach (mon_exp[i]) begin
      longint c = mon_exp[i].c;
      if (!mon_exp[i].decided) mon_exp[i].miss_cycle = miss_cycle_at(int'(c / 100000), int'(c % 100000));
    end
    mon_next_tick = 0;
  endfunction

  // Strobe cycles and abort point of a planned map, assuming the flywheel holds.
  function void pk_ref_model::map_times(ref_map m);
    longint c;
    bit l;
    int lead = (glob('h094) & 32'h1FFFF) + (glob('h098) & 32'hFFFF);
    foreach (m.strobes[i]) begin
      ref_word_cycle(m.frame, m.strobes[i].word, c, l);
      m.strobes[i].cycle = c;
      m.strobes[i].lane = l;
    end
    ref_word_cycle(m.frame, -lead, c, l);
    m.abort_cycle = c;
  endfunction

  function void pk_ref_model::ref_word_cycle(int unsigned frame, int word, output longint cycle,
                                             output bit lane);
    longint c0 = cur_cycle0;
    int ph = cur_phase;
    int steps = int'(frame - cur_frame);
    longint w;
    while (steps > 0) begin
      c0 += (ph == 0) ? 66666 : 66667;
      ph = (ph + 1) % 3;
      steps--;
    end
    while (steps < 0) begin
      ph = (ph + 2) % 3;
      c0 -= (ph == 0) ? 66666 : 66667;
      steps++;
    end
    w = longint'(ph) + longint'(word);
    cycle = c0 + floor_div3(2 * w) - floor_div3(2 * ph);
    lane = ((w % 3 + 3) % 3 == 1);
  endfunction

  // REPORTS
  function void pk_ref_model::apply_report(bit [63:0] beat);
    int a = beat[11:0];
    int o = beat[23:16];
    bit [2:0] tag = beat[26:24];
    int q = beat[55:32];
    int h = 0;
    int unsigned sent;
    int drop = REF_RPT_OK;
    if ((beat & 64'hFF00_0000_F800_F000) != 0) drop = REF_DROP_RSVD;
    else if (a >= 1024) drop = REF_DROP_RANGE;
    else if (!sla_active[a][127]) drop = REF_DROP_DISABLED;
    else if (sla_active[a][103:96] != o) drop = REF_DROP_ONU;
    else if (onu_state[o] != REF_OST_SERVICE) drop = REF_DROP_INACTIVE;
    else if (3'(cur_frame[2:0] - tag) > 3) drop = REF_DROP_TAG;
    if (drop != REF_RPT_OK) begin
      count.rpt_drop[drop]++;
      return;
    end
    // The report's frame is the latest one up to the current frame with this tag.
    sent = cur_frame - 3'(cur_frame[2:0] - tag);
    for (int e = 0; e < 3; e++) begin
      int unsigned d = hist_frame[a][e] - sent;
      if (hist_live[a][e] && d >= 1 && d <= 4) h += hist_grant[a][e];
    end
    est[a] = (q > h) ? 24'(q - h) : 24'd0;
    last_report[a] = cur_frame[15:0];
    count.rpt_accepted++;
  endfunction

  // The drop cause of a held report is known only once it is applied after the
  // run, so such a call returns REF_RPT_OK and the counters carry the outcome.
  function int pk_ref_model::ref_report(bit [63:0] beat, int unsigned frame, int unsigned fcycle);
    longint unsigned before_drop[6];
    if (frame != cur_frame) begin
      $display("pk_ref: report of frame %0d seen in frame %0d", frame, cur_frame);
      errors++;
    end
    if (fcycle >= ref_cutoff_cycle() && !run_done) begin
      held_reports.push_back(beat);
      held_after++;
      return REF_RPT_OK;
    end
    if (kept) begin
      held_reports.push_back(beat);
      return REF_RPT_OK;
    end
    if (fcycle < ref_cutoff_cycle() && run_done) begin
      $display("pk_ref: report before the cutoff of frame %0d given after its run", frame);
      errors++;
    end
    before_drop = count.rpt_drop;
    apply_report(beat);
    for (int c = 0; c < 6; c++) if (count.rpt_drop[c] != before_drop[c]) return c;
    return REF_RPT_OK;
  endfunction

  // DBA RUN
  function int pk_ref_model::take(int o, int a, int want);
    int ovh_need = opened[o] ? 0 : ovh(o);
    int rec_need = (tot[a] == 0) ? 1 : 0;
    int g;
    bit cut = 0;
    if (want == 0) return 0;
    if (recs < rec_need) begin
      g = 0;
      cut = 1;
    end else if (cap >= want + ovh_need) begin
      g = want;
    end else if (cap > ovh_need) begin
      g = cap - ovh_need;
      cut = 1;
    end else begin
      g = 0;
      cut = 1;
    end
    if (cut && sweep_rank[o] < cut_rank) cut_rank = sweep_rank[o];
    if (g > 0) begin
      cap = cap - g - ovh_need;
      recs = recs - rec_need;
      opened[o] = 1;
    end
    return g;
  endfunction

  // Takes the cutoff of frame n and reads out its notices.
  function void pk_ref_model::cutoff_taken(int unsigned n, output ref_pin_t found[$]);
    if (n != cur_frame || run_done) begin
      $display("pk_ref: run for frame %0d out of order (frame %0d)", n, cur_frame);
      errors++;
    end
    run_done = 1;
    for (int o = 0; o < 256; o++) cut_enable[o] = onu_state[o] == REF_OST_SERVICE;
    ntc_readout(n + 2, found);
  endfunction

  // Applies the held reports except the last keep, which come after a cutoff not yet run.
  function void pk_ref_model::apply_held(int keep);
    while (held_reports.size() > keep) apply_report(held_reports.pop_front());
  endfunction

  function ref_map pk_ref_model::ref_run(int unsigned n);
    ref_pin_t found[$];
    ref_map m;
    held_after = 0;
    cutoff_taken(n, found);
    m = run_frame(n, found, 1);
    apply_held(0);
    return m;
  endfunction

  function void pk_ref_model::ref_cutoff_at(int unsigned n, longint cycle);
    ref_pin_t found[$];
    int after = held_after;
    held_after = 0;
    cutoff_taken(n, found);

    // a cutoff already kept
    if (kept) begin
      if (cycle < run_first + longint'(run_min)) begin
        kept_drop(after);
      end else begin
        if (cycle < run_last + longint'(run_max)) begin
          $display("pk_ref: cutoff of frame %0d may come before or after the end of the run ahead of frame %0d's, which is not modelled",
                   n, kept_frame);
          errors++;
        end
        kept_start(after);
      end
    end

    if (!kept && cycle >= run_last + longint'(run_max)) begin
      void'(run_frame(n, found, 1));
      run_first = cycle;
      run_last = cycle;
      apply_held(0);
    end else begin
      kept = 1;
      kept_frame = n;
      kept_found = found;
      kept_enable = cut_enable;
      kept_sla = sla_active;
      kept_onu = onu_active;
      kept_reg = reg_active;
      kept_discarded = 0;
      kept_swaps = count.swaps;
    end
  endfunction

  // The run before has ended, so the kept cutoff's run starts. A swap since its cutoff changes
  // the tables of later runs and reports only, so the run is planned from the latched copy and
  // the active tables are put back after it.
  function void pk_ref_model::kept_start(int keep);
    bit [127:0] sla_now[1024] = sla_active;
    bit [63:0] onu_now[256] = onu_active;
    bit [31:0] reg_now[1024] = reg_active;
    bit enable_now[256] = cut_enable;
    sla_active = kept_sla;
    onu_active = kept_onu;
    reg_active = kept_reg;
    cut_enable = kept_enable;
    void'(run_frame(kept_frame, kept_found, !kept_discarded));
    // Its frame is below the swap frame plus 2, so a swap since its cutoff drops the entries
    // it wrote for the allocations whose history that swap dropped.
    if (count.swaps != kept_swaps)
      foreach (swap_dropped[a]) if (swap_dropped[a]) hist_live[a][(kept_frame+2)%3] = 0;
    sla_active = sla_now;
    onu_active = onu_now;
    reg_active = reg_now;
    cut_enable = enable_now;
    run_first += run_min;
    run_last += run_max;
    kept = 0;
    apply_held(keep);
  endfunction

  // A newer cutoff replaces the kept one, whose frame gets no run. Its pinned grants count
  // as expired.
  function void pk_ref_model::kept_drop(int keep);
    ntc.miss[REF_NTC_EXPIRED] += kept_found.size();
    kept_dropped++;
    kept = 0;
    apply_held(keep);
  endfunction

  function void pk_ref_model::ref_map_header(int unsigned t);
    if (kept && !kept_discarded && t == kept_frame + 2) kept_start(0);
  endfunction

  // Plans frame n + 2 from the pinned grants read out at its cutoff.
  function ref_map pk_ref_model::run_frame(int unsigned n, ref_pin_t found[$], bit queued);
    int unsigned t = n + 2;
    int sweep[$];
    int allocs[256][$];
    bit [31:0] poll = glob('h088);
    int poll_period = poll[7:0];
    int polls = poll[15:8];
    int poll_words = poll[31:16];
    int stale_frames = glob('h08C) & 8'hFF;
    longint unsigned w_all = 0, w_open = 0, l_room = 0, o_sum = 0;
    longint unsigned base, weight_sum, o_eff, num, share;
    bit all_open;
    ref_map m = new();

    window_decide(n);

    // sweep order and run start
    for (int k = 0; k < 256; k++) begin
      int o = (start_onu + k) % 256;
      sweep_rank[o] = 256;
      if (cut_enable[o]) begin
        int first = onu_active[o][49:40];
        int cnt = onu_active[o][60:56];
        sweep_rank[o] = sweep.size();
        sweep.push_back(o);
        for (int a = first; a < first + cnt && a < 1024; a++)
          if (sla_active[a][127]) allocs[o].push_back(a);
      end
      opened[o] = 0;
    end
    foreach (tot[a]) tot[a] = 0;
    quiet_start.delete();
    quiet_length.delete();
    if (qw_len.exists(t)) begin
      quiet_start.push_back(qw_start[t]);
      quiet_length.push_back(qw_len[t]);
    end
    cut_rank = 256;

    // pinned grants and capacity
    ntc_place(found);
    ntc_capacity();

    // pass 1
    foreach (sweep[i]) begin
      int o = sweep[i];
      foreach (allocs[o][j]) begin
        int a = allocs[o][j];
        int f = fixed_credit[a] + sla_active[a][22:0];
        int want = f >> 6;
        bit polled = 0;
        int g;
        if (stale_frames != 0 && 16'(n[15:0] - last_report[a]) > stale_frames) begin
          if (est[a] != 0) count.stale++;
          est[a] = 0;
        end
        est[a] = (est[a] > pin_words[a]) ? 24'(est[a] - pin_words[a]) : 24'd0;
        fixed_credit[a] = f[5:0];
        if (poll_period != 0 && 16'(t[15:0] - last_grant[a]) >= poll_period && polls > 0) begin
          want += poll_words;
          polled = 1;
        end
        g = take(o, a, want);
        if (polled && g > 0) polls--;
        tot[a] = g;
        est[a] = (est[a] > g) ? 24'(est[a] - g) : 24'd0;
      end
    end

    // pass 2 and classification
    foreach (sweep[i]) begin
      int o = sweep[i];
      bit any_classified = 0;
      foreach (allocs[o][j]) begin
        int a = allocs[o][j];
        int rem = est[a];
        int x = assured_credit[a] + sla_active[a][54:32];
        int maxr = sla_active[a][80:64];
        int weight = sla_active[a][95:88];
        longint unsigned room;
        if (rem == 0) begin
          assured_credit[a] = x[5:0];
        end else begin
          int want = ((x >> 6) < rem) ? (x >> 6) : rem;
          int g = take(o, a, want);
          est[a] = rem - g;
          tot[a] += g;
          if (est[a] == 0) assured_credit[a] = x[5:0];
          else if (g < want) assured_credit[a] = ((x - 64 * g) < sla_active[a][54:32]) ?
              23'(x - 64 * g) : sla_active[a][54:32];
          else assured_credit[a] = 23'(x - 64 * g);
        end
        room = (maxr > tot[a]) ? maxr - tot[a] : 0;
        if (est[a] < room) room = est[a];
        if (room > 0 && weight > 0) begin
          any_classified = 1;
          w_all += weight;
          if ((room << 18) < longint'(weight) * share_prev) l_room += room;
          else w_open += weight;
        end
      end
      if (any_classified && !opened[o]) o_sum += ovh(o);
    end

    // share
    all_open = (l_room + o_sum > cap);
    base = all_open ? cap : cap - l_room;
    weight_sum = all_open ? w_all : w_open;
    o_eff = (o_sum < (base >> 1)) ? o_sum : (base >> 1);
    num = base - o_eff;
    share = (weight_sum == 0) ? 0 : (num << 18) / weight_sum;

    // pass 3
    foreach (sweep[i]) begin
      int o = sweep[i];
      foreach (allocs[o][j]) begin
        int a = allocs[o][j];
        int maxr = sla_active[a][80:64];
        int weight = sla_active[a][95:88];
        longint unsigned room = (maxr > tot[a]) ? maxr - tot[a] : 0;
        int g = 0;
        if (est[a] < room) room = est[a];
        if (room > 0 && weight > 0) begin
          if (!all_open && (room << 18) < longint'(weight) * share_prev) begin
            g = take(o, a, int'(room));
          end else begin
            longint unsigned d = deficit[a] + ((longint'(weight) * share) >> 10);
            longint unsigned want;
            if (d > 25'h1FF_FFFF) d = 25'h1FF_FFFF;
            want = ((d >> 8) < room) ? (d >> 8) : room;
            g = take(o, a, int'(want));
            deficit[a] = 25'(d - 256 * g);
          end
        end
        tot[a] += g;
        est[a] -= g;
        if (est[a] == 0) deficit[a] = 0;
        if (tot[a] + pin_words[a] > 0) last_grant[a] = t[15:0];
        hist_grant[a][t%3] = 17'(tot[a] + pin_words[a]);
        hist_tag[a][t%3] = t[2:0];
        hist_frame[a][t%3] = t;
        hist_live[a][t%3] = 1;
      end
    end
    share_prev = share;

    // rotation
    if (cut_rank < 256) begin
      start_onu = sweep[cut_rank];
      count.dba_cut++;
    end else begin
      start_onu = (start_onu + 1) % 256;
    end

    // map records
    // A kept run that a slip discarded before it started opens no map, so its updates stay
    // queued in their places.
    m.frame = t;
    m.beats.push_back({4'h1, 28'd0, t});
    while (queued && eqd_queue.size() != 0 && m.updates.size() < 8) begin
      ref_eqd_update_t u = eqd_queue.pop_front();
      m.updates.push_back(u);
      m.beats.push_back({4'h7, u.onu[7:0], 30'd0, u.eqd});
    end
    pack(m, t, sweep, allocs);
    begin
      int count_records = m.beats.size() - 1;
      bit [31:0] crc = ref_crc32(m.beats);
      m.beats.push_back({4'hF, 12'd0, 16'(count_records), crc});
    end

    map_times(m);
    if (queued) maps.push_back(m);
    return m;
  endfunction

  // NOTICE STORE
  // Lowest enabled pinned slot of the active table owned by the allocation, or -1.
  function int pk_ref_model::ntc_slot(int alloc);
    for (int k = 0; k < 32; k++) begin
      bit [31:0] a = reg_active[('h200 >> 2) + 2 * k];
      bit [31:0] b = reg_active[('h204 >> 2) + 2 * k];
      if (a[31] && b[29:20] == alloc[9:0]) return k;
    end
    return -1;
  endfunction

  function int pk_ref_model::ref_notice(bit [63:0] beat, int unsigned frame, int unsigned fcycle);
    int a = beat[11:0];
    bit [16:0] demand = beat[48:32];
    int unsigned open = frame + ((fcycle < ref_cutoff_cycle()) ? 2 : 3);
    int d = 16'(beat[31:16] - open[15:0]);
    int unsigned target = open + d;
    int row = target % 16;
    bit [4:0] tag = target[4:0];
    int k;
    if (!notice_en) return REF_NTC_DISCARDED;
    ntc.accepted++;

    // checks at acceptance
    k = ((beat & REF_NTC_RSVD) != 0 || a >= 1024) ? -1 : ntc_slot(a);
    if (k < 0) begin
      ntc.miss[REF_NTC_NO_SLOT]++;
      return REF_NTC_NO_SLOT;
    end
    if (d >= 32768) begin
      ntc.miss[REF_NTC_LATE]++;
      return REF_NTC_LATE;
    end
    if (d >= 16) begin
      ntc.miss[REF_NTC_HORIZON]++;
      return REF_NTC_HORIZON;
    end

    // cell update
    if (ntc_demand[row][k] == 0) begin
      ntc_demand[row][k] = demand;
      ntc_alloc[row][k] = a[9:0];
      ntc_tag[row][k] = tag;
      return REF_NTC_STORED;
    end
    if (ntc_tag[row][k] == tag && ntc_alloc[row][k] == a[9:0]) begin
      int sum = int'(ntc_demand[row][k]) + int'(demand);
      ntc_demand[row][k] = (sum > 131071) ? 17'd131071 : 17'(sum);
      return REF_NTC_STORED;
    end
    if (ntc_tag[row][k] == tag) ntc.miss[REF_NTC_REASSIGNED]++;
    else ntc.miss[REF_NTC_EXPIRED]++;
    ntc_demand[row][k] = demand;
    ntc_alloc[row][k] = a[9:0];
    ntc_tag[row][k] = tag;
    return REF_NTC_STORED;
  endfunction

  // Reads and empties the cells of frame t at its cutoff.
  function void pk_ref_model::ntc_readout(int unsigned t, output ref_pin_t found[$]);
    int row = t % 16;
    found.delete();
    if (!notice_en) return;

    for (int k = 0; k < 32; k++) begin
      bit [31:0] slot_a = reg_active[('h200 >> 2) + 2 * k];
      bit [31:0] slot_b = reg_active[('h204 >> 2) + 2 * k];
      int a = ntc_alloc[row][k];
      int o = sla_active[a][103:96];
      int demand = ntc_demand[row][k];
      int size = slot_b[16:0];
      if (demand == 0) continue;
      ntc_demand[row][k] = '0;
      if (ntc_tag[row][k] != t[4:0]) ntc.miss[REF_NTC_EXPIRED]++;
      else if (!slot_a[31] || slot_b[29:20] != a[9:0]) ntc.miss[REF_NTC_REASSIGNED]++;
      else if (onu_state[o] != REF_OST_SERVICE) ntc.miss[REF_NTC_DISABLED]++;
      else begin
        ref_pin_t pin;
        if (demand > size) ntc.miss[REF_NTC_TRUNCATED]++;
        pin.slot = k;
        pin.alloc = a;
        pin.onu = o;
        pin.profile = onu_active[o][37:36];
        pin.start = slot_a[16:0];
        pin.words = (demand > size) ? size : demand;
        pin.length = ovh(o) + pin.words;
        if (pin.words != 0) found.push_back(pin);
      end
    end
  endfunction

  // Keeps the pinned grants of the run that no quiet window hits.
  function void pk_ref_model::ntc_place(ref_pin_t found[$]);
    pins.delete();
    foreach (pin_words[a]) pin_words[a] = 0;

    // quiet windows win over pinned bursts
    foreach (found[i]) begin
      bit hit = 0;
      foreach (quiet_start[q])
        if (found[i].start < quiet_start[q] + quiet_length[q] &&
            quiet_start[q] < found[i].start + found[i].length)
          hit = 1;
      if (hit) ntc.miss[REF_NTC_QW_DROP]++;
      else pins.push_back(found[i]);
    end
    pins.sort(x) with (x.start);
    foreach (pins[i]) pin_words[pins[i].alloc] += pins[i].words;
  endfunction

  // Capacity and record budget with the kept pinned bursts and the quiet windows as obstacles.
  function void pk_ref_model::ntc_capacity();
    int free_words = 100000;
    int obstacles = pins.size() + quiet_start.size();
    int ovh_max = 0;
    for (int p = 0; p < 4; p++) begin
      int o = prof_field(p, 0) + prof_field(p, 8) + prof_field(p, 16);
      if (o > ovh_max) ovh_max = o;
    end
    foreach (pins[i]) free_words -= pins[i].length;
    foreach (quiet_length[q]) free_words -= quiet_length[q];
    cap = free_words - obstacles * ovh_max;
    recs = 512 - pins.size() - obstacles;
  endfunction

  // PACKING
  function void pk_ref_model::emit_burst(ref_map m, ref_burst_t b);
    int p = b.profile;
    int at = b.start + prof_field(p, 0) + prof_field(p, 8) + prof_field(p, 16);
    int delim = b.start + prof_field(p, 0) + prof_field(p, 8);
    m.beats.push_back(ref_record(4'h3, b.onu, p, b.start, b.length));
    foreach (b.alloc[i]) begin
      m.beats.push_back(ref_record(b.pinned ? 4'h4 : 4'h2, b.onu, b.alloc[i], at, b.words[i]));
      at += b.words[i];
    end
    m.strobes.push_back('{kind: STB_RESET, frame: m.frame, word: delim - prof_field(p, 24),
                          profile: p[1:0], cycle: 0, lane: 0});
    m.strobes.push_back('{kind: STB_OPEN, frame: m.frame, word: delim - prof_field(p, 32),
                          profile: p[1:0], cycle: 0, lane: 0});
    m.strobes.push_back('{kind: STB_CLOSE, frame: m.frame, word: delim + prof_field(p, 40),
                          profile: p[1:0], cycle: 0, lane: 0});
    add_expected(m, 0, b.onu, m.frame, delim - prof_field(p, 24), delim - prof_field(p, 32),
                 delim + prof_field(p, 40), delim, b.start + b.length - 1);
  endfunction

  // Bursts in sweep order from word 0, split at pinned bursts and quiet windows, then every
  // burst in start order.
  function void pk_ref_model::pack(ref_map m, int unsigned t, int sweep[$], int allocs[256][$]);
    ref_burst_t placed[$];
    ref_burst_t pinned[$];
    int obstacle_start[$];
    int obstacle_end[$];
    int pos = 0;
    int next = 0;
    int i = 0;
    int j = 0;
    bit [63:0] window_item = '0;

    // obstacles in start order
    foreach (pins[k]) begin
      obstacle_start.push_back(pins[k].start);
      obstacle_end.push_back(pins[k].start + pins[k].length);
    end
    foreach (quiet_start[q]) begin
      obstacle_start.push_back(quiet_start[q]);
      obstacle_end.push_back(quiet_start[q] + quiet_length[q]);
    end
    for (int x = 1; x < obstacle_start.size(); x++)
      for (int y = x; y > 0 && obstacle_start[y-1] > obstacle_start[y]; y--) begin
        int s0 = obstacle_start[y];
        int e0 = obstacle_end[y];
        obstacle_start[y] = obstacle_start[y-1];
        obstacle_end[y] = obstacle_end[y-1];
        obstacle_start[y-1] = s0;
        obstacle_end[y-1] = e0;
      end

    // DBA bursts
    foreach (sweep[k]) begin
      int o = sweep[k];
      int p = onu_active[o][37:36];
      int head = ovh(o);
      int left_alloc[$];
      int left_words[$];
      foreach (allocs[o][g])
        if (tot[allocs[o][g]] > 0) begin
          left_alloc.push_back(allocs[o][g]);
          left_words.push_back(tot[allocs[o][g]]);
        end
      while (left_alloc.size() != 0) begin
        int limit;
        int total = 0;
        ref_burst_t b;
        while (next < obstacle_start.size() && obstacle_end[next] <= pos) next++;
        if (next < obstacle_start.size() && obstacle_start[next] <= pos) begin
          pos = obstacle_end[next];
          continue;
        end
        limit = (next < obstacle_start.size()) ? obstacle_start[next] : 100000;
        foreach (left_words[g]) total += left_words[g];
        b.start = pos;
        b.onu = o;
        b.profile = p;
        b.pinned = 0;
        if (pos + head + total <= limit) begin
          b.length = head + total;
          b.alloc = left_alloc;
          b.words = left_words;
          left_alloc.delete();
          left_words.delete();
          placed.push_back(b);
          pos += b.length;
        end else if (next < obstacle_start.size() && pos + head < limit) begin
          int room = limit - pos - head;
          b.length = limit - pos;
          while (room > 0) begin
            int part = (left_words[0] < room) ? left_words[0] : room;
            b.alloc.push_back(left_alloc[0]);
            b.words.push_back(part);
            left_words[0] -= part;
            room -= part;
            if (left_words[0] == 0) begin
              void'(left_alloc.pop_front());
              void'(left_words.pop_front());
            end
          end
          placed.push_back(b);
          pos = obstacle_end[next];
        end else if (next < obstacle_start.size()) begin
          pos = obstacle_end[next];
        end else begin
          $display("pk_ref: burst of ONU %0d at word %0d does not fit frame %0d", o, pos, m.frame);
          errors++;
          left_alloc.delete();
          left_words.delete();
        end
      end
    end

    // pinned bursts
    foreach (pins[k]) begin
      ref_burst_t b;
      b.start = pins[k].start;
      b.length = pins[k].length;
      b.onu = pins[k].onu;
      b.profile = pins[k].profile;
      b.pinned = 1;
      b.alloc.push_back(pins[k].alloc);
      b.words.push_back(pins[k].words);
      pinned.push_back(b);
    end

    if (win_record.exists(t)) begin
      window_item = win_record[t];
      win_record.delete(t);
    end

    // records in start order, the window record ahead of the first burst that
    // starts after its grant
    while (i < placed.size() || j < pinned.size()) begin
      ref_burst_t b;
      if (j == pinned.size() || (i < placed.size() && placed[i].start < pinned[j].start)) begin
        b = placed[i];
        i++;
      end else begin
        b = pinned[j];
        j++;
      end
      if (window_item != 0 && b.start > window_item[33:17]) begin
        m.beats.push_back(window_item);
        window_item = '0;
      end
      emit_burst(m, b);
    end
    if (window_item != 0) m.beats.push_back(window_item);

    // window strobes and its expected burst go with the frame of its opening word
    if (win_strobes.exists(t)) begin
      foreach (win_strobes[t][k]) m.strobes.push_back(win_strobes[t][k]);
      if (win_out && win_t == t) begin
        int wb = prof_field(0, 0) + prof_field(0, 8) + prof_field(0, 16) + 8;
        int delim = win_w + win_g0pre0;
        add_expected(m, 1, win_disc ? 0 : win_onu, t, delim - prof_field(0, 24),
                     delim - prof_field(0, 32),
                     win_w + win_len - wb + win_g0pre0 + prof_field(0, 40),
                     win_w + win_ew + win_g0pre0, win_w + win_len - 1);
      end
      win_strobes.delete(t);
    end
  endfunction

  // DELIVERY
  function void pk_ref_model::ref_map_delivered(int unsigned t);
    ref_map m;
    if (maps.size() == 0 || maps[0].frame != t) begin
      $display("pk_ref: map for frame %0d delivered out of order", t);
      errors++;
      return;
    end
    m = maps.pop_front();
    foreach (m.updates[i]) begin
      int o = m.updates[i].onu;
      if (onu_seq[o] == m.updates[i].seq && onu_state[o] == REF_OST_EQD_PEND) begin
        onu_state[o] = REF_OST_SERVICE;
        onu_eqd[o] = m.updates[i].eqd;
      end
      release_at[t].push_back(o);
    end
    foreach (m.expected[i]) mon_exp.push_back(m.expected[i]);
  endfunction

  function void pk_ref_model::ref_map_aborted(int unsigned t);
    ref_map m;
    if (maps.size() == 0 || maps[0].frame != t) begin
      $display("pk_ref: map for frame %0d aborted out of order", t);
      errors++;
      return;
    end
    m = maps.pop_front();
    if (win_out && (t == win_t || (win_two && t == win_t + 1))) window_cancel();
    foreach (m.updates[i]) begin
      bit queued = 0;
      foreach (eqd_queue[k]) if (eqd_queue[k].onu == m.updates[i].onu) queued = 1;
      if (!queued && onu_seq[m.updates[i].onu] == m.updates[i].seq) begin
        if (m.updates[i].ranging) queue_ranging(m.updates[i].onu, m.updates[i].eqd, m.updates[i].seq);
        else eqd_queue.push_back(m.updates[i]);
      end
    end
  endfunction

  // CONTEXT READ BACK
  function bit [127:0] pk_ref_model::ref_alloc_ctx(int a);
    bit [127:0] e = '0;
    e[23:0] = est[a];
    e[39:24] = last_report[a];
    e[55:40] = last_grant[a];
    for (int h = 0; h < 3; h++) e[56+20*h+:20] = {hist_tag[a][h], hist_grant[a][h]};
    return e;
  endfunction

  function bit [63:0] pk_ref_model::ref_onu_ctx(int o);
    bit [63:0] e = '0;
    e[21:0] = onu_eqd[o];
    e[26:24] = 3'(onu_state[o]);
    e[31] = drift_hold[o];
    e[47:32] = drift_sum[o];
    e[55:48] = 8'(miss_run[o]);
    e[63:56] = 8'(drift_count[o]);
    return e;
  endfunction

  // WINDOWS, EQD AND MONITOR
  function void pk_ref_model::vr_reset();
    win_out = 0;
    win_armed = 0;
    range_last_onu = 255;
    retry_onu = -1;
    foreach (attempts[o]) attempts[o] = 0;
    disc_pending = 0;
    disc_count = 0;
    qw_start.delete();
    qw_len.delete();
    win_record.delete();
    win_strobes.delete();
    disc_log_word.delete();
    disc_log_bit.delete();
    mon_exp.delete();
    foreach (drift_sum[o]) begin
      drift_sum[o] = 0;
      drift_count[o] = 0;
      drift_hold[o] = 0;
      miss_run[o] = 0;
      last_err[o] = 0;
      max_abs_err[o] = 0;
      corrections[o] = 0;
    end
    release_at.delete();
    imm_drift_window = 512;
    imm_drift_thresh = 32'h0004_0010;
    imm_miss_limit = 4;
    mon_onu_reg = 0;
    range_onu_reg = 0;
    n_ranged = 0;
    n_range_fail = 0;
    n_disc_ovf = 0;
    n_unmatched = 0;
    n_missing = 0;
    n_suspend = 0;
    n_rogue = 0;
    n_corrections = 0;
    n_windows = 0;
    n_cancelled = 0;
    rogue_frame_count.delete();
    mon_next_tick = 0;
  endfunction

  function longint pk_ref_model::word_pos(int unsigned frame, int word);
    return longint'(frame) * 100000 + word;
  endfunction

  function int pk_ref_model::ref_quiet_words(int unsigned t);
    return qw_len.exists(t) ? qw_len[t] : 0;
  endfunction

  // Word positions of the lane-0 and lane-1 words of a cycle, from the current frame.
  function void pk_ref_model::cycle_words(longint cycle, output longint lane0, output longint lane1,
                                          output bit two);
    longint k = cycle - cur_cycle0 + floor_div3(2 * cur_phase);
    longint u0;
    if (k % 2 == 0) begin
      u0 = 3 * (k / 2);
      two = 1;
    end else begin
      u0 = (3 * k + 1) / 2;
      two = 0;
    end
    lane0 = longint'(cur_frame) * 100000 + u0 - cur_phase;
    lane1 = lane0 + 1;
  endfunction

  function void pk_ref_model::queue_ranging(int o, bit [21:0] value, int seq);
    int at = 0;
    foreach (eqd_queue[i]) if (eqd_queue[i].onu == o) begin
      eqd_queue.delete(i);
      break;
    end
    while (at < eqd_queue.size() && eqd_queue[at].ranging) at++;
    eqd_queue.insert(at, '{onu: o, eqd: value, seq: seq, ranging: 1});
  endfunction

  // Decides the window of the run that plans frame n + 2.
  function void pk_ref_model::window_decide(int unsigned n);
    int unsigned t = n + 2;
    int period = glob('h0A4) & 32'hFFFF;
    int retry = glob('h0AC) & 32'hF;
    int qw = glob('h090) & 32'h1FFFF;
    int eqd_max = glob('h09C) & 32'h3F_FFFF;
    int resp = glob('h0A0) & 32'hFFFF;
    int spread = glob('h0A8) & 32'h1FFFF;
    int ew = (eqd_max + 31) / 32;
    int b = prof_field(0, 0) + prof_field(0, 8) + prof_field(0, 16) + 8;
    int onu = -1;
    bit disc = 0;
    int len;
    int w;
    int g;
    bit two;

    if (period != 0) begin
      disc_count++;
      if (disc_count >= period) begin
        disc_pending = 1;
        disc_count = 0;
      end
    end
    if (win_out) return;

    // candidates in order
    if (retry_onu >= 0 && attempts[retry_onu] < ((retry == 0) ? 1 : retry)) onu = retry_onu;
    else begin
      for (int k = 1; k <= 256 && onu < 0; k++) begin
        int o = (range_last_onu + k) % 256;
        if (onu_active[o][33:32] == 2'd1 &&
            (onu_state[o] == REF_OST_UNRANGED || onu_state[o] == REF_OST_SUSPENDED))
          onu = o;
      end
      if (onu < 0 && disc_pending) disc = 1;
    end
    if (onu < 0 && !disc) return;

    // placement
    len = ew + resp + b + (disc ? spread : 0);
    if (!window_place(len, ew, b, qw, w, two)) return;

    win_out = 1;
    win_two = two;
    win_disc = disc;
    win_onu = disc ? 0 : onu;
    win_t = t;
    win_w = w;
    win_len = len;
    win_ew = ew;
    win_resp = resp;
    win_g0pre0 = prof_field(0, 0) + prof_field(0, 8);
    win_inside = 0;
    begin
      longint c;
      bit lane;
      ref_word_cycle(t, w + len - 1, c, lane);
      win_result_cycle = c + 512;
      win_armed = 1;
    end
    n_windows++;
    if (disc) disc_pending = 0;
    else range_last_onu = onu;

    qw_start[t] = w;
    qw_len[t] = win_two ? 100000 - w : len;
    if (win_two) begin
      qw_start[t+1] = 0;
      qw_len[t+1] = len - (100000 - w);
    end

    // record in the map of the frame that holds the grant
    g = w + ew;
    begin
      bit [63:0] r = '0;
      int unsigned rt = (g < 100000) ? t : t + 1;
      r[63:60] = disc ? 4'h6 : 4'h5;
      if (!disc) r[59:52] = onu[7:0];
      r[33:17] = 17'((g < 100000) ? g : g - 100000);
      r[16:0] = 17'(b);
      win_record[rt] = r;
    end

    // strobes as one long burst of profile 0, the close in the frame of the last word
    begin
      int delim = w + win_g0pre0;
      int close_word = w + len - b + win_g0pre0 + prof_field(0, 40);
      win_strobes[t].push_back('{kind: STB_RESET, frame: t, word: delim - prof_field(0, 24),
                                 profile: 2'd0, cycle: 0, lane: 0});
      win_strobes[t].push_back('{kind: STB_OPEN, frame: t, word: delim - prof_field(0, 32),
                                 profile: 2'd0, cycle: 0, lane: 0});
      // the close of a window in two parts belongs to the map of the second frame
      if (win_two)
        win_strobes[t+1].push_back('{kind: STB_CLOSE, frame: t + 1, word: close_word - 100000,
                                     profile: 2'd0, cycle: 0, lane: 0});
      else
        win_strobes[t].push_back('{kind: STB_CLOSE, frame: t, word: close_word, profile: 2'd0,
                                   cycle: 0, lane: 0});
    end
  endfunction

  // Opening word w of a window of len words, and whether it has two parts. A grant that would
  // cross the frame end moves the window to 100,000 - ew.
  function bit pk_ref_model::window_place(int len, int ew, int b, int qw, output int w,
                                          output bit two);
    two = 0;
    w = 100000 - len;
    if (len <= qw) return 1;
    if (len > 2 * qw || len > 100000) return 0;
    two = 1;
    w = 100000 - qw;
    if (w + ew < 100000 && 100000 < w + ew + b) begin
      w = 100000 - ew;
      return len - ew <= qw;
    end
    return 1;
  endfunction

  function void pk_ref_model::window_cancel();
    win_out = 0;
    win_armed = 0;
    n_cancelled++;
  endfunction

  function bit [31:0] pk_ref_model::ref_disc_log_read();
    bit [31:0] value = '0;
    if (disc_log_word.size() == 0) return value;
    value[31] = 1'b1;
    value[21:17] = 5'(disc_log_bit.pop_front());
    value[16:0] = 17'(disc_log_word.pop_front());
    return value;
  endfunction

  function void pk_ref_model::window_result();
    win_out = 0;
    win_armed = 0;
    if (win_disc) return;
    begin
      int o = win_onu;
      int retry = glob('h0AC) & 32'hF;
      longint d_r = word_pos(win_t, win_w + win_ew + win_g0pre0 + win_resp);
      longint value = 32 * d_r - (32 * win_first_pos + win_first_bit);
      int eqd_max = glob('h09C) & 32'h3F_FFFF;
      if (win_inside == 1 && value >= 0 && value <= eqd_max) begin
        onu_eqd[o] = 22'(value);
        onu_state[o] = REF_OST_EQD_PEND;
        eqd_seq++;
        onu_seq[o] = eqd_seq;
        queue_ranging(o, 22'(value), eqd_seq);
        attempts[o] = 0;
        retry_onu = -1;
        n_ranged++;
      end else begin
        attempts[o]++;
        if (attempts[o] >= ((retry == 0) ? 1 : retry)) begin
          onu_state[o] = REF_OST_FAILED;
          range_onu_reg = o;
          n_range_fail++;
          retry_onu = -1;
        end else retry_onu = o;
      end
    end
  endfunction

  function void pk_ref_model::suspend(int o, int cause);
    n_suspend++;
    mon_onu_reg = (cause << 8) | o;
    onu_state[o] = REF_OST_SUSPENDED;
  endfunction

  function void pk_ref_model::drift_sample(int o, int err);
    int k = (imm_drift_thresh >> 16) & 15;
    int thresh = imm_drift_thresh & 16'hFFFF;
    if (k > 7) k = 7;
    if (drift_hold[o]) return;
    drift_sum[o] = drift_sum[o] + 16'(err);
    drift_count[o]++;
    if (drift_count[o] == (1 << k)) begin
      int sum = $signed(drift_sum[o]);
      int mean = (sum >= 0) ? (sum >> k) : -((-sum + (1 << k) - 1) >> k);
      drift_sum[o] = 0;
      drift_count[o] = 0;
      if (mean > thresh || mean < -thresh) begin
        longint value = longint'(onu_eqd[o]) - mean;
        if (value < 0) value = 0;
        if (value > 4194303) value = 4194303;
        onu_eqd[o] = 22'(value);
        eqd_seq++;
        onu_seq[o] = eqd_seq;
        queue_update(o, 22'(value), eqd_seq);
        drift_hold[o] = 1;
        n_corrections++;
        corrections[o]++;
      end
    end
  endfunction

  function void pk_ref_model::add_expected(ref_map m, int kind, int onu, int unsigned t, int r,
                                           int o, int c, int d, int l);
    ref_expected_t x;
    x.window = (kind != 0);
    x.onu = onu;
    x.r = word_pos(t, r);
    x.o = word_pos(t, o);
    x.c = word_pos(t, c);
    x.d = word_pos(t, d);
    x.l = word_pos(t, l);
    x.miss_cycle = miss_cycle_at(t, c);
    x.taken = 0;
    x.decided = 0;
    m.expected.push_back(x);
  endfunction

  // An expected burst is decided missing in the first cycle whose lane-0 word lies after C + 384.
  function longint pk_ref_model::miss_cycle_at(int unsigned t, int c);
    longint cy;
    bit lane;
    ref_word_cycle(t, c + 385, cy, lane);
    return lane ? cy + 1 : cy;
  endfunction

  function void pk_ref_model::ref_measure(int word, int bits, longint cycle);
    longint lane0, lane1, last, pos;
    bit two;
    int unsigned f;
    int best = -1;
    cycle_words(cycle, lane0, lane1, two);
    last = two ? lane1 : lane0;
    f = int'(last / 100000);
    if (word > last % 100000) f--;
    pos = word_pos(f, word);

    // ranging and discovery
    if (win_out) begin
      longint rel = pos - word_pos(win_t, win_w);
      if (rel >= 0 && rel < win_len) begin
        if (win_disc) begin
          if (disc_log_word.size() == 32) n_disc_ovf++;
          else begin
            disc_log_word.push_back(word);
            disc_log_bit.push_back(bits);
          end
        end else begin
          if (win_inside == 0) begin
            win_first_pos = pos;
            win_first_bit = bits;
          end
          win_inside++;
        end
      end
    end

    // arrival monitor
    foreach (mon_exp[i]) begin
      if (pos < mon_exp[i].o || pos > mon_exp[i].c) continue;
      if (!mon_exp[i].window && (mon_exp[i].taken || mon_exp[i].decided)) continue;
      if (best < 0 || mon_exp[i].o < mon_exp[best].o) best = i;
    end
    if (best < 0) begin
      n_unmatched++;
      return;
    end
    if (mon_exp[best].window) return;
    begin
      int o = mon_exp[best].onu;
      longint err = 32 * (pos - mon_exp[best].d) + bits;
      mon_exp[best].taken = 1;
      miss_run[o] = 0;
      last_err[o] = int'(err);
      if ((err < 0 ? -err : err) > max_abs_err[o]) max_abs_err[o] = int'(err < 0 ? -err : err);
      if (err > imm_drift_window || err < -imm_drift_window) suspend(o, 1);
      else drift_sample(o, int'(err));
    end
  endfunction

  function void pk_ref_model::ref_energy(bit [1:0] energy, longint cycle);
    longint pos[2];
    bit two;
    // an honest ONU may arrive early or late by its drift window
    longint margin = (longint'(imm_drift_window) + 31) / 32;
    cycle_words(cycle, pos[0], pos[1], two);
    for (int l = 0; l < 2; l++) begin
      bit covered = 0;
      if (!energy[l] || (l == 1 && !two)) continue;
      foreach (mon_exp[i]) begin
        longint last = (mon_exp[i].c > mon_exp[i].l) ? mon_exp[i].c : mon_exp[i].l;
        if (pos[l] >= mon_exp[i].r - margin && pos[l] <= last + margin) covered = 1;
      end
      if (!covered) begin
        int unsigned f = int'(pos[l] / 100000);
        n_rogue++;
        if (rogue_frame_count.exists(f)) rogue_frame_count[f]++;
        else rogue_frame_count[f] = 1;
      end
    end
  endfunction

  // Window results, missing bursts and the end of expected bursts, each cycle.
  function void pk_ref_model::ref_tick(longint cycle);
    longint lane0, lane1;
    bit two;
    if (!aligned) return;
    if (win_out && win_armed && cycle >= win_result_cycle) window_result();
    if (cycle < mon_next_tick) return;
    mon_next_tick = cycle + 64;
    cycle_words(cycle, lane0, lane1, two);
    for (int i = 0; i < mon_exp.size(); i++) begin
      longint last = (mon_exp[i].c > mon_exp[i].l) ? mon_exp[i].c : mon_exp[i].l;
      if (!mon_exp[i].decided && mon_exp[i].miss_cycle < mon_next_tick)
        mon_next_tick = mon_exp[i].miss_cycle;
      if (!mon_exp[i].decided && cycle >= mon_exp[i].miss_cycle) begin
        mon_exp[i].decided = 1;
        if (!mon_exp[i].window && !mon_exp[i].taken) begin
          int o = mon_exp[i].onu;
          n_missing++;
          if (miss_run[o] < 255) miss_run[o]++;
          if (imm_miss_limit != 0 && miss_run[o] == imm_miss_limit) suspend(o, 2);
        end
      end
      // kept past the largest drift margin (2,048 words) for the energy rule
      if (mon_exp[i].decided && last + 2048 < lane0 - 4) begin
        mon_exp.delete(i);
        i--;
      end
    end
  endfunction

endpackage
