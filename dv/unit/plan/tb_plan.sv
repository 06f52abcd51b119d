// Unit testbench of pk_plan with a placement model of its own.
`timescale 1ns / 1ps
`include "pk_defs.vh"

module tb_plan;

  localparam int FRAME = `PK_FRAME_WORDS;
  localparam int RUNS = 60;
  localparam int WATCHDOG = 4_000_000;

  // Where a run meets its slip.
  typedef enum int {
    SLIP_NONE,
    SLIP_BEFORE_START,  // between the cutoff and run_start
    SLIP_AT_CUTOFF,
    SLIP_BEFORE_OBS,  // after run_start, with the window list held back
    SLIP_AT_OBS,  // in the cap_valid cycle
    SLIP_IN_EQD,
    SLIP_IN_PLACE,
    SLIP_AT_LATER_CUT,  // a realign cutoff between run_cutoff and run_start
    SLIP_NONE_LATER_CUT,  // a later cutoff alone in that time
    SLIP_AT_DROPPED_CUT  // a realign cutoff there that a later one replaces
  } slip_e;

  // DUT SIGNALS
  logic         clk = 1'b0;
  logic         rst = 1'b1;
  logic         tb_cutoff = 1'b0;
  logic         tb_slip = 1'b0;
  logic         run_cutoff = 1'b0;
  logic [ 31:0] run_frame = '0;
  logic         cutoff_drop = 1'b0;
  logic         run_start = 1'b0;
  logic [255:0] cfg_profiles = '0;
  logic [  9:0] cfg_ovh_max = '0;
  logic         pin_valid = 1'b0;
  logic         pin_ready;
  logic [ 16:0] pin_offset = '0;
  logic [ 16:0] pin_words = '0;
  logic [  9:0] pin_alloc = '0;
  logic [  7:0] pin_onu = '0;
  logic [  1:0] pin_prof = '0;
  logic         pin_last = 1'b0;
  logic         qw_valid = 1'b0;
  logic         qw_ready;
  logic [ 16:0] qw_start = '0;
  logic [ 16:0] qw_words = '0;
  logic         qw_last = 1'b0;
  logic [ 39:0] qw_info = '0;
  logic         eqd_valid = 1'b0;
  logic         eqd_ready;
  logic [  7:0] eqd_onu = '0;
  logic [ 21:0] eqd_value = '0;
  logic         cap_valid;
  logic [ 16:0] cap_free_words;
  logic [  5:0] cap_obstacles;
  logic [  5:0] cap_pinned;
  logic         gnt_valid = 1'b0;
  logic [  7:0] gnt_onu = '0;
  logic [  9:0] gnt_alloc = '0;
  logic [ 16:0] gnt_words = '0;
  logic [  1:0] gnt_prof = '0;
  logic         gnt_first = 1'b0;
  logic         gnt_last = 1'b0;
  logic         dba_done = 1'b0;
  logic         rec_valid;
  logic [ 63:0] rec_data;
  logic         burst_valid;
  logic [ 98:0] burst_data;
  logic         map_open;
  logic [  2:0] map_tag;
  logic [ 31:0] map_frame;
  logic         map_close;
  logic         ev_pin_drop;
  logic         pin_kept_valid;
  logic [  9:0] pin_kept_alloc;
  logic [ 16:0] pin_kept_words;
  logic         slip_on_cap = 1'b0;

  // A slip in the cycle the observation step ends can only follow cap_valid.
  wire          slip_in = tb_slip || (slip_on_cap && cap_valid);

  always #1 clk = ~clk;

  pk_plan dut (
      .clk(clk),
      .rst(rst),
      .tb_cutoff(tb_cutoff),
      .tb_slip(slip_in),
      .run_cutoff(run_cutoff),
      .run_frame(run_frame),
      .cutoff_drop(cutoff_drop),
      .run_start(run_start),
      .cfg_profiles(cfg_profiles),
      .cfg_ovh_max(cfg_ovh_max),
      .pin_valid(pin_valid),
      .pin_ready(pin_ready),
      .pin_offset(pin_offset),
      .pin_words(pin_words),
      .pin_alloc(pin_alloc),
      .pin_onu(pin_onu),
      .pin_prof(pin_prof),
      .pin_last(pin_last),
      .qw_valid(qw_valid),
      .qw_ready(qw_ready),
      .qw_start(qw_start),
      .qw_words(qw_words),
      .qw_last(qw_last),
      .qw_info(qw_info),
      .eqd_valid(eqd_valid),
      .eqd_ready(eqd_ready),
      .eqd_onu(eqd_onu),
      .eqd_value(eqd_value),
      .cap_valid(cap_valid),
      .cap_free_words(cap_free_words),
      .cap_obstacles(cap_obstacles),
      .cap_pinned(cap_pinned),
      .gnt_valid(gnt_valid),
      .gnt_onu(gnt_onu),
      .gnt_alloc(gnt_alloc),
      .gnt_words(gnt_words),
      .gnt_prof(gnt_prof),
      .gnt_first(gnt_first),
      .gnt_last(gnt_last),
      .dba_done(dba_done),
      .rec_valid(rec_valid),
      .rec_data(rec_data),
      .burst_valid(burst_valid),
      .burst_data(burst_data),
      .map_open(map_open),
      .map_tag(map_tag),
      .map_frame(map_frame),
      .map_close(map_close),
      .ev_pin_drop(ev_pin_drop),
      .pin_kept_valid(pin_kept_valid),
      .pin_kept_alloc(pin_kept_alloc),
      .pin_kept_words(pin_kept_words)
  );

  // STIMULUS AND MODEL STATE
  // A quiet window part; kind 2 or 3 is a ranging or discovery window part.
  typedef struct {
    int start;
    int words;
    int kind;
    int onu;
    bit head;
    bit tail;
    bit grant;
    int gword;
    int blen;
  } qw_t;

  typedef struct {
    int offset;
    int words;
    int alloc;
    int onu;
    int prof;
  } pin_t;

  typedef struct {
    bit pin;
    int start;
    int stop;
    int words;
    int alloc;
    int onu;
    int prof;
    int qi;
  } obs_t;

  typedef struct {
    int alloc;
    int words;
  } gnt_t;

  int guard[4], pre[4], delim[4], reset_lead[4], open_lead[4], close_lag[4];
  qw_t qws[$];
  pin_t pins[$];
  obs_t obs[$];
  bit [63:0] eqds[$];
  int grp_onu[$], grp_prof[$], grp_first[$];
  gnt_t grp_gnt[$][$];
  bit [63:0] exp_rec[$], got_rec[$];
  bit [98:0] exp_desc[$], got_desc[$];
  bit [26:0] exp_kept[$], got_kept[$];
  int exp_drops, got_drops;
  int exp_free, exp_k, exp_pinned;
  bit cap_seen, open_seen, close_seen;
  int errors;
  int n_splits, n_cuts, n_skips, max_recs, n_windows;
  int cycles;
  bit discard;
  int list_hold = -1;
  bit list_newer;  // the waiting window list belongs to a newer cutoff
  int got_lists;
  int eqd_open_cycles;
  bit cut_pending;
  int cut_pending_frame;
  int n_slip_runs;

  function automatic int ovh(int p);
    return guard[p] + pre[p] + delim[p];
  endfunction

  function automatic int ovh_max();
    int m = 0;
    for (int p = 0; p < 4; p++) if (ovh(p) > m) m = ovh(p);
    return m;
  endfunction

  function automatic bit [63:0] burst_rec(int onu, int prof, int start, int len);
    bit [63:0] r = '0;
    r[63:60] = `PK_RT_BURST;
    r[59:52] = onu[7:0];
    r[51:50] = prof[1:0];
    r[33:17] = start[16:0];
    r[16:0]  = len[16:0];
    return r;
  endfunction

  function automatic bit [63:0] grant_rec(bit [3:0] kind, int onu, int alloc, int start, int len);
    bit [63:0] r = '0;
    r[63:60] = kind;
    r[59:52] = onu[7:0];
    r[49:40] = alloc[9:0];
    r[33:17] = start[16:0];
    r[16:0]  = len[16:0];
    return r;
  endfunction

  function automatic bit [98:0] desc_full(int kind, int onu, int prof, int start, int close_start,
                                          bit head, bit tail, int first, int count);
    bit [98:0] d = '0;
    int dw = start + guard[prof] + pre[prof];
    int cw = close_start + guard[prof] + pre[prof];
    int rs = head ? dw - reset_lead[prof] : -131072;
    int op = head ? dw - open_lead[prof] : -131072;
    int cl = tail ? cw + close_lag[prof] : -131072;
    d[17:0]  = rs[17:0];
    d[35:18] = op[17:0];
    d[53:36] = cl[17:0];
    d[55:54] = prof[1:0];
    d[63:56] = onu[7:0];
    d[81:64] = dw[17:0];
    d[91:82] = first[9:0];
    d[96:92] = count[4:0];
    d[98:97] = kind[1:0];
    return d;
  endfunction

  function automatic bit [98:0] desc(int kind, int onu, int prof, int start, int first, int count);
    return desc_full(kind, onu, prof, start, start, 1, 1, first, count);
  endfunction

  function automatic bit [63:0] window_rec(int kind, int onu, int start, int len);
    bit [63:0] r = '0;
    r[63:60] = (kind == 3) ? `PK_RT_DISCOVERY : `PK_RT_RANGING;
    r[59:52] = (kind == 3) ? 8'd0 : onu[7:0];
    r[33:17] = start[16:0];
    r[16:0]  = len[16:0];
    return r;
  endfunction

  // MODEL: OBSTACLES
  task automatic model_obstacles();
    obs_t o;
    int   qi = 0;
    int   used = 0;
    exp_drops = 0;
    exp_k = 0;
    exp_pinned = 0;
    obs.delete();
    exp_kept.delete();
    foreach (qws[i]) used += qws[i].words;
    foreach (pins[i]) begin
      int pstop = pins[i].offset + ovh(pins[i].prof) + pins[i].words;
      bit hit = 0;
      foreach (qws[j]) begin
        if (pins[i].offset < qws[j].start + qws[j].words && qws[j].start < pstop) hit = 1;
      end
      while (qi < qws.size() && qws[qi].start <= pins[i].offset) begin
        o = '{0, qws[qi].start, qws[qi].start + qws[qi].words, 0, 0, 0, 0, qi};
        obs.push_back(o);
        qi++;
      end
      if (hit) begin
        exp_drops++;
      end else begin
        o = '{1, pins[i].offset, pstop, pins[i].words, pins[i].alloc, pins[i].onu, pins[i].prof, 0};
        obs.push_back(o);
        used += pstop - pins[i].offset;
        exp_pinned++;
        exp_kept.push_back({pins[i].alloc[9:0], pins[i].words[16:0]});
      end
    end
    while (qi < qws.size()) begin
      o = '{0, qws[qi].start, qws[qi].start + qws[qi].words, 0, 0, 0, 0, qi};
      obs.push_back(o);
      qi++;
    end
    exp_k = obs.size();
    exp_free = FRAME - used;
  endtask

  // MODEL: PLACEMENT
  // A burst starts only where its overhead and at least one payload word fit
  // before the next obstacle; closer obstacles are passed first.
  task automatic model_place();
    int pos = 0;
    int oi = 0;
    exp_rec.delete();
    exp_desc.delete();
    foreach (eqds[i]) if (i < `PK_MAX_EQD_UPD) exp_rec.push_back(eqds[i]);
    foreach (grp_onu[g]) begin
      gnt_t rem[$];
      int onu = grp_onu[g];
      int prof = grp_prof[g];
      foreach (grp_gnt[g][k]) if (grp_gnt[g][k].words != 0) rem.push_back(grp_gnt[g][k]);
      while (rem.size() != 0) begin
        int pay = 0;
        int len;
        foreach (rem[k]) pay += rem[k].words;
        len = ovh(prof) + pay;
        if (oi < obs.size() && obs[oi].start <= pos + ovh(prof)) begin
          n_skips++;
          emit_obstacle(oi, pos);
        end else if (oi >= obs.size() || pos + len <= obs[oi].start) begin
          int gp = pos + ovh(prof);
          exp_rec.push_back(burst_rec(onu, prof, pos, len));
          exp_desc.push_back(desc(0, onu, prof, pos, exp_rec.size(), rem.size()));
          foreach (rem[k]) begin
            exp_rec.push_back(grant_rec(`PK_RT_GRANT, onu, rem[k].alloc, gp, rem[k].words));
            gp += rem[k].words;
          end
          rem.delete();
          pos = gp;
        end else begin
          int gp = pos + ovh(prof);
          int lim = obs[oi].start;
          int first = exp_rec.size() + 1;
          exp_rec.push_back(burst_rec(onu, prof, pos, lim - pos));
          n_splits++;
          while (gp < lim) begin
            if (gp + rem[0].words <= lim) begin
              exp_rec.push_back(grant_rec(`PK_RT_GRANT, onu, rem[0].alloc, gp, rem[0].words));
              gp += rem[0].words;
              void'(rem.pop_front());
            end else begin
              exp_rec.push_back(grant_rec(`PK_RT_GRANT, onu, rem[0].alloc, gp, lim - gp));
              n_cuts++;
              rem[0].words -= lim - gp;
              gp = lim;
            end
          end
          exp_desc.push_back(desc(0, onu, prof, pos, first, exp_rec.size() - first));
          emit_obstacle(oi, pos);
        end
      end
    end
    while (oi < obs.size()) emit_obstacle(oi, pos);
  endtask

  task automatic emit_obstacle(inout int oi, inout int pos);
    obs_t o = obs[oi];
    if (o.pin) begin
      exp_rec.push_back(burst_rec(o.onu, o.prof, o.start, o.stop - o.start));
      exp_desc.push_back(desc(1, o.onu, o.prof, o.start, exp_rec.size(), 1));
      exp_rec.push_back(grant_rec(`PK_RT_PINNED, o.onu, o.alloc, o.stop - o.words, o.words));
    end else if (qws[o.qi].kind >= 2) begin
      qw_t q = qws[o.qi];
      int first = q.grant ? exp_rec.size() : 0;
      if (q.grant) exp_rec.push_back(window_rec(q.kind, q.onu, q.gword, q.blen));
      exp_desc.push_back(desc_full(q.kind, q.onu, 0, o.start, o.stop - q.blen, q.head, q.tail,
                                   first, 0));
      n_windows++;
    end
    pos = o.stop;
    oi++;
  endtask

  // STIMULUS GENERATION
  task automatic gen_profiles(bit big);
    for (int p = 0; p < 4; p++) begin
      guard[p] = big ? 255 - $urandom_range(0, 3) : $urandom_range(0, 40);
      pre[p] = big ? 255 - $urandom_range(0, 3) : $urandom_range(1, 100);
      delim[p] = big ? 255 - $urandom_range(0, 3) : $urandom_range(4, 40);
      reset_lead[p] = $urandom_range(0, 255);
      open_lead[p] = $urandom_range(0, 255);
      close_lag[p] = $urandom_range(0, 255);
      cfg_profiles[p*64+:64] = {
        16'd0,
        close_lag[p][7:0],
        open_lead[p][7:0],
        reset_lead[p][7:0],
        delim[p][7:0],
        pre[p][7:0],
        guard[p][7:0]
      };
    end
    cfg_ovh_max = 10'(ovh_max());
  endtask

  task automatic gen_obstacles(int mode);
    int cur;
    int n;
    qws.delete();
    pins.delete();
    if (mode == 0) return;
    n   = $urandom_range(0, 4);
    cur = $urandom_range(0, 30000);
    for (int i = 0; i < n; i++) begin
      qw_t q;
      q.start = cur;
      q.words = $urandom_range(1, 4000);
      if (q.start + q.words > FRAME) break;
      q.kind = $urandom_range(0, 3);
      if (q.kind == 1) q.kind = 2;
      q.onu = $urandom_range(0, 255);
      // a part holds the window start, its end or both
      q.head = $urandom_range(0, 1);
      q.tail = q.head ? $urandom_range(0, 1) : 1'b1;
      q.grant = $urandom_range(0, 1);
      // the grant record lies inside its part
      q.blen = $urandom_range(1, (q.words < 1000) ? q.words : 1000);
      q.gword = q.start + $urandom_range(0, q.words - q.blen);
      qws.push_back(q);
      cur = q.start + q.words + $urandom_range(0, 25000);
    end
    n   = $urandom_range(0, (mode == 2) ? 32 : 10);
    cur = $urandom_range(0, 5000);
    for (int i = 0; i < n; i++) begin
      pin_t pn;
      pn.prof = $urandom_range(0, 3);
      pn.words = $urandom_range(1, (mode == 2) ? 600 : 3000);
      pn.offset = cur;
      pn.alloc = $urandom_range(0, 1023);
      pn.onu = $urandom_range(0, 255);
      if (pn.offset + ovh(pn.prof) + pn.words > FRAME) break;
      pins.push_back(pn);
      cur = pn.offset + ovh(pn.prof) + pn.words + $urandom_range(0, (mode == 2) ? 2000 : 12000);
    end
    // Put one pinned burst right on a quiet window.
    if (mode == 3 && qws.size() != 0) begin
      pin_t pn;
      pn.prof = 0;
      pn.words = 10;
      pn.offset = qws[0].start;
      pn.alloc = 5;
      pn.onu = 6;
      pins.delete();
      pins.push_back(pn);
    end
  endtask

  task automatic gen_grants(int budget, int rec_budget, int fill_pct, bit dense);
    int onu = $urandom_range(0, 255);
    int left = budget * fill_pct / 100;
    int recs = rec_budget;
    int first_alloc = 0;
    grp_onu.delete();
    grp_prof.delete();
    grp_first.delete();
    grp_gnt.delete();
    for (int g = 0; g < 256; g++) begin
      gnt_t gl[$];
      int n = $urandom_range(1, 16);
      int prof = $urandom_range(0, 3);
      bit zero_grp = ($urandom_range(0, 5) == 0);
      int need = ovh(prof);
      for (int k = 0; k < n; k++) begin
        gnt_t e;
        e.alloc = (first_alloc + k) % 1024;
        e.words = 0;
        if (!zero_grp && $urandom_range(0, 3) != 0 && recs > 0) begin
          int w = dense ? $urandom_range(
              1, 60
          ) : $urandom_range(
              1, ($urandom_range(0, 9) == 0) ? 6000 : 400
          );
          if (need + w <= left) begin
            e.words = w;
            need += w;
            recs--;
          end
        end
        gl.push_back(e);
      end
      if (need > ovh(prof)) left -= need;
      grp_onu.push_back((onu + g) % 256);
      grp_prof.push_back(prof);
      grp_gnt.push_back(gl);
      first_alloc += n;
      if (left < 50 || recs == 0 || (!dense && $urandom_range(0, 99) == 0)) break;
    end
  endtask

  // DRIVERS
  // Stimulus changes at the falling edge and is taken at the rising edge.
  // The window list always comes, an empty one as one beat of no words, and
  // sometimes late.
  task automatic drive_lists();
    // pk_range has replaced the list of this run with the newer cutoff's,
    // which stays on offer for the run after it. pk_plan ends the list step
    // at once, so the pinned grants come without a delay.
    if (!list_newer)
      repeat ((list_hold >= 0) ? list_hold : $urandom_range(0, 1) * $urandom_range(0, 12))
        @(negedge clk);
    if (list_newer) begin
      qw_valid = 1'b1;
      qw_start = '0;
      qw_words = '0;
      qw_last  = 1'b1;
      qw_info  = '0;
    end else if (qws.size() == 0) begin
      qw_valid = 1'b1;
      qw_start = 17'($urandom());
      qw_words = '0;
      qw_last  = 1'b1;
      qw_info  = {$urandom(), 8'($urandom())};
      while (!qw_ready) @(negedge clk);
      @(negedge clk);
      qw_valid = 1'b0;
    end
    foreach (qws[i]) begin
      qw_valid = 1'b1;
      qw_start = 17'(qws[i].start);
      qw_words = 17'(qws[i].words);
      qw_last  = (i == qws.size() - 1);
      qw_info = {
        2'(qws[i].kind),
        8'(qws[i].onu),
        qws[i].head,
        qws[i].tail,
        qws[i].grant,
        17'(qws[i].gword),
        10'(qws[i].blen)
      };
      while (!qw_ready) @(negedge clk);
      @(negedge clk);
      qw_valid = 1'b0;
      repeat ($urandom_range(0, 2)) @(negedge clk);
    end
    foreach (pins[i]) begin
      pin_valid = 1'b1;
      pin_offset = 17'(pins[i].offset);
      pin_words = 17'(pins[i].words);
      pin_alloc = 10'(pins[i].alloc);
      pin_onu = 8'(pins[i].onu);
      pin_prof = 2'(pins[i].prof);
      pin_last = (i == pins.size() - 1);
      while (!pin_ready) @(negedge clk);
      @(negedge clk);
      pin_valid = 1'b0;
      repeat ($urandom_range(0, 3)) @(negedge clk);
    end
    if (list_newer) begin
      while (!cap_seen) @(negedge clk);
      qw_valid = 1'b0;
    end
  endtask

  task automatic drive_eqd();
    while (!cap_valid) @(negedge clk);
    @(negedge clk);
    if (!map_open) return;
    repeat ($urandom_range(0, 2)) @(negedge clk);
    foreach (eqds[i]) begin
      eqd_valid = 1'b1;
      eqd_onu   = eqds[i][59:52];
      eqd_value = eqds[i][21:0];
      // Past eight updates the window must stay shut.
      if (i >= `PK_MAX_EQD_UPD) begin
        repeat (10) begin
          if (eqd_ready) begin
            $display("ERROR eqd_ready after %0d updates", i);
            errors++;
          end
          @(negedge clk);
        end
        break;
      end
      // The window shuts 16 cycles after map_open.
      repeat (20) if (!eqd_ready) @(negedge clk);
      if (!eqd_ready) begin
        $display("ERROR EqD update %0d not taken", i);
        errors++;
        break;
      end
      @(negedge clk);
    end
    eqd_valid = 1'b0;
  endtask

  task automatic drive_grants();
    repeat ($urandom_range(0, 20)) @(negedge clk);
    foreach (grp_gnt[g]) begin
      foreach (grp_gnt[g][k]) begin
        gnt_valid = 1'b1;
        gnt_onu   = 8'(grp_onu[g]);
        gnt_alloc = 10'(grp_gnt[g][k].alloc);
        gnt_words = 17'(grp_gnt[g][k].words);
        gnt_prof  = 2'(grp_prof[g]);
        gnt_first = (k == 0);
        gnt_last  = (k == grp_gnt[g].size() - 1);
        @(negedge clk);
        gnt_valid = 1'b0;
        if ($urandom_range(0, 3) == 0) repeat ($urandom_range(1, 3)) @(negedge clk);
      end
    end
    repeat ($urandom_range(1, 5)) @(negedge clk);
    dba_done = 1'b1;
    @(negedge clk);
    dba_done = 1'b0;
  endtask

  // MONITOR
  always @(posedge clk) begin
    if (!rst) begin
      if (rec_valid) got_rec.push_back(rec_data);
      if (burst_valid) got_desc.push_back(burst_data);
      if (ev_pin_drop) got_drops++;
      if (pin_kept_valid) got_kept.push_back({pin_kept_alloc, pin_kept_words});
      if (eqd_ready) eqd_open_cycles++;
      if (map_open) open_seen = 1;
      if (map_close) close_seen = 1;
      if (qw_valid && qw_ready) got_lists++;
      if (cap_valid) begin
        cap_seen = 1;
        if (cap_free_words != 17'(exp_free) || cap_obstacles != 6'(exp_k) ||
            cap_pinned != 6'(exp_pinned)) begin
          $display("ERROR cap free %0d k %0d pinned %0d, expected %0d %0d %0d", cap_free_words,
                   cap_obstacles, cap_pinned, exp_free, exp_k, exp_pinned);
          errors++;
        end
      end
    end
  end

  always @(posedge clk) begin
    cycles++;
    if (cycles > WATCHDOG) begin
      $display("FAIL unit_plan: watchdog at cycle %0d", cycles);
      $finish;
    end
  end

  function automatic void compare(int run);
    if (got_rec.size() != exp_rec.size()) begin
      $display("ERROR run %0d: %0d records, expected %0d", run, got_rec.size(), exp_rec.size());
      errors++;
    end
    for (int i = 0; i < got_rec.size() && i < exp_rec.size(); i++) begin
      if (got_rec[i] != exp_rec[i]) begin
        $display("ERROR run %0d record %0d: %h, expected %h", run, i, got_rec[i], exp_rec[i]);
        errors++;
        break;
      end
    end
    if (got_desc.size() != exp_desc.size()) begin
      $display("ERROR run %0d: %0d descriptors, expected %0d", run, got_desc.size(),
               exp_desc.size());
      errors++;
    end
    for (int i = 0; i < got_desc.size() && i < exp_desc.size(); i++) begin
      if (got_desc[i] != exp_desc[i]) begin
        $display("ERROR run %0d descriptor %0d: %h, expected %h", run, i, got_desc[i], exp_desc[i]);
        errors++;
        break;
      end
    end
    if (got_drops != exp_drops) begin
      $display("ERROR run %0d: %0d pinned drops, expected %0d", run, got_drops, exp_drops);
      errors++;
    end
    if (got_kept != exp_kept) begin
      $display("ERROR run %0d: %0d kept pinned grants, expected %0d", run, got_kept.size(),
               exp_kept.size());
      errors++;
    end
  endfunction

  // SLIP INJECTION
  // The slip of a run in progress may carry the cutoff of the next frame, as
  // a realign does with a CUTOFF of 0 or 1. The next run then starts from it.
  // A later cutoff can also come alone.
  task automatic pulse_time(bit with_slip, bit with_cut);
    tb_slip = with_slip;
    if (with_cut) begin
      tb_cutoff = 1'b1;
      cut_pending = 1;
      cut_pending_frame = $urandom();
    end
    @(negedge clk);
    tb_slip   = 1'b0;
    tb_cutoff = 1'b0;
  endtask

  task automatic slip_late(int run, slip_e at);
    $display("ERROR run %0d: the %s slip came too late", run, at.name());
    errors++;
  endtask

  task automatic inject_slip(int run, slip_e at, bit with_cut);
    int eqd_recs = (eqds.size() < `PK_MAX_EQD_UPD) ? eqds.size() : `PK_MAX_EQD_UPD;
    case (at)
      SLIP_BEFORE_OBS: begin
        repeat ($urandom_range(1, 10)) @(negedge clk);
        if (cap_seen) slip_late(run, at);
        pulse_time(1'b1, with_cut);
      end
      SLIP_AT_OBS: begin
        slip_on_cap = 1'b1;
        while (!cap_seen) @(negedge clk);
        slip_on_cap = 1'b0;
      end
      SLIP_IN_EQD, SLIP_IN_PLACE: begin
        while (!open_seen) @(negedge clk);
        while (at == SLIP_IN_PLACE && got_rec.size() <= eqd_recs && !close_seen) @(negedge clk);
        // Records of the map must still be to come.
        if (close_seen || got_rec.size() >= exp_rec.size() ||
            (at == SLIP_IN_EQD && got_desc.size() != 0)) begin
          slip_late(run, at);
        end
        pulse_time(1'b1, with_cut);
      end
      default: ;
    endcase
  endtask

  // ONE RUN
  // A slip after the cutoff cycle, up to the cycle the observation step ends,
  // discards the run. A cutoff in the slip cycle belongs to the new time, so
  // its run plans normally, and a later slip leaves the map whole for pk_map
  // to abort.
  task automatic do_run(int run, int mode, slip_e slip_at, bit slip_cut);
    int budget, rec_budget;
    int n_eqd;
    int cut_frame = $urandom();
    bit [31:0] want_frame;
    bit from_slip = cut_pending;
    string how;
    gen_profiles(run % 7 == 3);
    gen_obstacles(mode);
    // pk_rpt keeps the later cutoff while it drains, so the run still plans
    // the frame of its own cutoff and the next run plans the later one.
    list_newer = slip_at inside {SLIP_AT_LATER_CUT, SLIP_NONE_LATER_CUT, SLIP_AT_DROPPED_CUT};
    if (list_newer) qws.delete();
    model_obstacles();
    eqds.delete();
    n_eqd = $urandom_range(0, 10);
    for (int i = 0; i < n_eqd; i++) begin
      bit [63:0] r = '0;
      r[63:60] = `PK_RT_EQD;
      r[59:52] = 8'($urandom());
      r[21:0]  = 22'($urandom());
      eqds.push_back(r);
    end
    budget = exp_free - exp_k * ovh_max();
    rec_budget = `PK_MAX_RECORDS - exp_pinned - exp_k;
    gen_grants(budget, rec_budget,
               (run % 3 == 0 || slip_at == SLIP_IN_PLACE) ? 100 : $urandom_range(5, 100),
               run % 5 == 4);
    model_place();
    got_rec.delete();
    got_desc.delete();
    got_kept.delete();
    got_drops = 0;
    got_lists = 0;
    eqd_open_cycles = 0;
    cap_seen = 0;
    open_seen = 0;
    close_seen = 0;
    discard = slip_at inside {
      SLIP_BEFORE_START, SLIP_BEFORE_OBS, SLIP_AT_OBS, SLIP_AT_LATER_CUT, SLIP_AT_DROPPED_CUT
    };
    if (discard) exp_rec.delete();
    if (discard) exp_desc.delete();
    list_hold = (slip_at == SLIP_BEFORE_OBS) ? 20 : -1;
    if (!(slip_at inside {SLIP_NONE, SLIP_NONE_LATER_CUT})) n_slip_runs++;

    @(negedge clk);
    if (from_slip) begin
      cut_frame = cut_pending_frame;
      cut_pending = 0;
    end else begin
      tb_cutoff = 1'b1;
      tb_slip   = (slip_at == SLIP_AT_CUTOFF);
      @(negedge clk);
      tb_cutoff = 1'b0;
      tb_slip   = 1'b0;
    end

    // pk_rpt gives run_cutoff in the cycle after the cutoff at the earliest,
    // and run_start one cycle later still.
    run_cutoff = 1'b1;
    run_frame  = 32'(cut_frame);
    @(negedge clk);
    run_cutoff = 1'b0;
    repeat ((slip_at == SLIP_AT_CUTOFF) ? 0 : $urandom_range(0, 29)) @(negedge clk);
    if (slip_at == SLIP_BEFORE_START) begin
      tb_slip = 1'b1;
      @(negedge clk);
      tb_slip = 1'b0;
    end
    if (list_newer) begin
      pulse_time(slip_at != SLIP_NONE_LATER_CUT, 1'b1);
      repeat ($urandom_range(0, 5)) @(negedge clk);
    end
    if (slip_at == SLIP_AT_DROPPED_CUT) begin
      pulse_time(1'b0, 1'b1);
      cutoff_drop = 1'b1;
      @(negedge clk);
      cutoff_drop = 1'b0;
    end
    run_start = 1'b1;
    fork
      drive_lists();
      begin
        @(negedge clk);
        run_start = 1'b0;
        inject_slip(run, slip_at, slip_cut);
      end
      drive_eqd();
      begin
        while (!cap_valid) @(negedge clk);
        @(negedge clk);
        drive_grants();
      end
    join
    want_frame = 32'(cut_frame + 2);
    // A missing map_close shows as an error, not as a hang.
    repeat (10) @(posedge clk);
    while (dut.state_reg != 4'd0) @(posedge clk);
    repeat (2) @(posedge clk);
    if (!cap_seen) begin
      $display("ERROR run %0d: no cap_valid", run);
      errors++;
    end
    if (got_lists != (list_newer ? 0 : qws.size() + (qws.size() == 0))) begin
      $display("ERROR run %0d: %0d window list beats taken with slip %s", run, got_lists,
               slip_at.name());
      errors++;
    end
    if (open_seen == discard || close_seen == discard) begin
      $display("ERROR run %0d: map_open %0d map_close %0d with slip %s", run, open_seen,
               close_seen, slip_at.name());
      errors++;
    end
    if (discard && eqd_open_cycles != 0) begin
      $display("ERROR run %0d: eqd_ready high in %0d cycles of a discarded run", run,
               eqd_open_cycles);
      errors++;
    end
    if (!discard && (map_frame != want_frame || map_tag != want_frame[2:0])) begin
      $display("ERROR run %0d: map frame %0d tag %0d, expected %0d", run, map_frame, map_tag,
               want_frame);
      errors++;
    end
    compare(run);
    if (got_rec.size() > max_recs) max_recs = got_rec.size();
    how = slip_at.name();
    if (slip_cut) how = {how, " with a cutoff"};
    if (from_slip) how = {how, " from the cutoff of the slip"};
    $display("run %0d mode %0d %s: %0d records, %0d bursts, %0d obstacles, %0d drops", run, mode,
             how, got_rec.size(), got_desc.size(), exp_k, got_drops);
    repeat ($urandom_range(1, 50)) @(posedge clk);
  endtask

  initial begin
    slip_e corners[10] = '{
        SLIP_AT_CUTOFF,
        SLIP_BEFORE_OBS,
        SLIP_AT_OBS,
        SLIP_IN_EQD,
        SLIP_IN_PLACE,
        SLIP_BEFORE_OBS,
        SLIP_IN_PLACE,
        SLIP_AT_LATER_CUT,
        SLIP_NONE_LATER_CUT,
        SLIP_AT_DROPPED_CUT
    };
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    repeat (5) @(negedge clk);
    rst = 1'b0;
    repeat (5) @(negedge clk);
    for (int run = 0; run < RUNS; run++) begin
      do_run(run, (run < 10) ? 0 : (run % 4), (run == 20 || run == 41) ? SLIP_BEFORE_START :
             SLIP_NONE, 0);
    end

    // SLIP CORNERS
    // Each slip is followed by a run without one, which must plan normally.
    foreach (corners[c]) begin
      do_run(RUNS + 2 * c, c % 3, corners[c], c inside {5, 6});
      do_run(RUNS + 2 * c + 1, (c + 1) % 4, SLIP_NONE, 0);
    end

    $display("splits %0d, cut grants %0d, obstacles stepped over %0d, most records %0d", n_splits,
             n_cuts, n_skips, max_recs);
    $display("window parts %0d, runs with a slip %0d", n_windows, n_slip_runs);
    if (n_splits == 0 || n_cuts == 0 || n_windows == 0) begin
      $display("ERROR no burst was split at an obstacle");
      errors++;
    end
    if (errors == 0) $display("PASS unit_plan");
    else $display("FAIL unit_plan: %0d errors", errors);
    $finish;
  end

endmodule
