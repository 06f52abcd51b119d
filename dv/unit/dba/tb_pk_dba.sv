// Unit testbench of pk_dba against the transaction-level model, frame after frame.
`timescale 1ns / 1ps
`include "pk_defs.vh"

module tb_pk_dba;
  import pk_dba_model_pkg::*;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1 clk = ~clk;

  // DUT PORTS
  logic                   dba_init_done;
  logic [`PK_FRAME_W-1:0] tb_frame = '0;
  logic                   tb_cutoff = 1'b0;
  logic [            1:0] tb_mod3 = 2'd0;
  logic                   run_start = 1'b0;
  logic [          255:0] cfg_profiles = '0;
  logic [            9:0] cfg_ovh_max = '0;
  logic [            7:0] cfg_poll_period = '0;
  logic [           15:0] cfg_poll_words = '0;
  logic [            7:0] cfg_poll_limit = '0;
  logic [            7:0] cfg_stale_frames = '0;
  logic [`PK_NUM_ONU-1:0] grant_en = '0;
  logic                   sla_rd_en;
  logic [`PK_ALLOC_W-1:0] sla_rd_addr;
  logic                   sla_rd_valid;
  logic [          127:0] sla_rd_data;
  logic                   onu_rd_en;
  logic [  `PK_ONU_W-1:0] onu_rd_addr;
  logic                   onu_rd_valid;
  logic [           63:0] onu_rd_data;
  logic                   ctx_active;
  logic                   ctx_gap;
  logic                   ctx_rd_en;
  logic [`PK_ALLOC_W-1:0] ctx_rd_addr;
  logic [          127:0] ctx_rd_data;
  logic                   ctx_wr_en;
  logic [`PK_ALLOC_W-1:0] ctx_wr_addr;
  logic [          127:0] ctx_wr_data;
  logic                   cap_valid = 1'b0;
  logic [ `PK_WORD_W-1:0] cap_free_words = '0;
  logic [            5:0] cap_obstacles = '0;
  logic [            5:0] cap_pinned = '0;
  logic                   pin_kept_valid = 1'b0;
  logic [`PK_ALLOC_W-1:0] pin_kept_alloc = '0;
  logic [`PK_GRANT_W-1:0] pin_kept_words = '0;
  logic                   gnt_valid;
  logic [  `PK_ONU_W-1:0] gnt_onu;
  logic [`PK_ALLOC_W-1:0] gnt_alloc;
  logic [`PK_GRANT_W-1:0] gnt_words;
  logic [ `PK_PROF_W-1:0] gnt_prof;
  logic                   gnt_first;
  logic                   gnt_last;
  logic                   dba_busy;
  logic                   dba_done;
  logic                   ev_stale;
  logic                   ev_cut;

  pk_dba dut (
      .clk(clk),
      .rst(rst),
      .dba_init_done(dba_init_done),
      .tb_frame(tb_frame),
      .tb_cutoff(tb_cutoff),
      .tb_mod3(tb_mod3),
      .tb_slip(1'b0),
      .run_start(run_start),
      .cfg_profiles(cfg_profiles),
      .cfg_ovh_max(cfg_ovh_max),
      .cfg_poll_period(cfg_poll_period),
      .cfg_poll_words(cfg_poll_words),
      .cfg_poll_limit(cfg_poll_limit),
      .cfg_stale_frames(cfg_stale_frames),
      .grant_en(grant_en),
      .sla_rd_en(sla_rd_en),
      .sla_rd_addr(sla_rd_addr),
      .sla_rd_valid(sla_rd_valid),
      .sla_rd_data(sla_rd_data),
      .onu_rd_en(onu_rd_en),
      .onu_rd_addr(onu_rd_addr),
      .onu_rd_valid(onu_rd_valid),
      .onu_rd_data(onu_rd_data),
      .ctx_active(ctx_active),
      .ctx_gap(ctx_gap),
      .ctx_rd_en(ctx_rd_en),
      .ctx_rd_addr(ctx_rd_addr),
      .ctx_rd_data(ctx_rd_data),
      .ctx_wr_en(ctx_wr_en),
      .ctx_wr_addr(ctx_wr_addr),
      .ctx_wr_data(ctx_wr_data),
      .cap_valid(cap_valid),
      .cap_free_words(cap_free_words),
      .cap_obstacles(cap_obstacles),
      .cap_pinned(cap_pinned),
      .pin_kept_valid(pin_kept_valid),
      .pin_kept_alloc(pin_kept_alloc),
      .pin_kept_words(pin_kept_words),
      .gnt_valid(gnt_valid),
      .gnt_onu(gnt_onu),
      .gnt_alloc(gnt_alloc),
      .gnt_words(gnt_words),
      .gnt_prof(gnt_prof),
      .gnt_first(gnt_first),
      .gnt_last(gnt_last),
      .dba_busy(dba_busy),
      .dba_done(dba_done),
      .ev_stale(ev_stale),
      .ev_cut(ev_cut)
  );

  // TABLE AND CONTEXT MODELS, LATENCY 3
  bit [127:0] sla_mem[1024];
  bit [63:0] onu_mem[256];
  bit [127:0] ctx_mem[1024];

  logic [2:0] sla_pipe_en;
  logic [127:0] sla_pipe[3];
  logic [2:0] onu_pipe_en;
  logic [63:0] onu_pipe[3];
  logic [127:0] ctx_pipe[3];

  always @(posedge clk) begin
    sla_pipe_en <= {sla_pipe_en[1:0], sla_rd_en};
    sla_pipe[0] <= sla_rd_en ? sla_mem[sla_rd_addr] : {4{$urandom}};
    sla_pipe[1] <= sla_pipe[0];
    sla_pipe[2] <= sla_pipe[1];
    onu_pipe_en <= {onu_pipe_en[1:0], onu_rd_en};
    onu_pipe[0] <= onu_rd_en ? onu_mem[onu_rd_addr] : {2{$urandom}};
    onu_pipe[1] <= onu_pipe[0];
    onu_pipe[2] <= onu_pipe[1];
    ctx_pipe[0] <= ctx_rd_en ? ctx_mem[ctx_rd_addr] : {4{$urandom}};
    ctx_pipe[1] <= ctx_pipe[0];
    ctx_pipe[2] <= ctx_pipe[1];
    if (ctx_wr_en && !rst) ctx_mem[ctx_wr_addr] <= ctx_wr_data;
  end

  assign sla_rd_valid = sla_pipe_en[2];
  assign sla_rd_data  = sla_pipe[2];
  assign onu_rd_valid = onu_pipe_en[2];
  assign onu_rd_data  = onu_pipe[2];
  assign ctx_rd_data  = ctx_pipe[2];

  // BEAT AND EVENT CAPTURE
  beat_t beats_seen[$];
  int    stale_seen;
  int    cut_seen;
  int    done_seen;

  int trace_alloc = -1;

  always @(posedge clk) begin
    if (ctx_wr_en && !rst && int'(ctx_wr_addr) == trace_alloc) begin
      $display("trace: pass %0d writes est %0d hist %h %h %h", dut.pass_reg, ctx_wr_data[23:0],
               ctx_wr_data[75:56], ctx_wr_data[95:76], ctx_wr_data[115:96]);
    end
    if (dut.u_pass.e_valid_reg && dut.u_pass.e_act_reg && int'(dut.u_pass.e_alloc_reg) == trace_alloc) begin
      $display("trace: pass %0d take want %0d grant %0d cap %0d opened %0d", dut.pass_reg,
               dut.u_pass.u_take.want_sel, dut.u_pass.u_take.take_words, dut.u_pass.u_take.cap_reg,
               dut.u_pass.u_take.opened_now);
    end
    if (gnt_valid) begin
      beat_t b;
      b.onu   = gnt_onu;
      b.alloc = gnt_alloc;
      b.words = gnt_words;
      b.prof  = gnt_prof;
      b.first = gnt_first;
      b.last  = gnt_last;
      beats_seen.push_back(b);
    end
    if (ev_stale) stale_seen++;
    if (ev_cut) cut_seen++;
    if (dba_done) done_seen++;
  end

  // OUT-OF-RUN CHECKS
  // A done pulse may only close a run that run_start opened, and the pass
  // pipeline must be empty whenever no run is in progress. The pipeline is
  // read inside the DUT, because a stray slot there leaves no trace at the
  // ports once the next run reloads the ONU flags.
  bit run_open = 1'b0;
  int done_stray = 0;
  int pipe_stray = 0;

  always @(posedge clk) begin
    if (rst) begin
      run_open <= 1'b0;
    end else begin
      if (dba_done && !run_open) begin
        done_stray++;
        $display("ERROR: dba_done without a run at %0t", $time);
      end
      if (!dba_busy && !dut.pass_idle) begin
        pipe_stray++;
        $display("ERROR: pass pipeline busy outside a run at %0t", $time);
      end
      if (run_start) run_open <= 1'b1;
      else if (dba_done) run_open <= 1'b0;
    end
  end

  task automatic check_strays(string where);
    if (done_stray != 0) fail($sformatf("%s: %0d dba_done pulses without a run", where, done_stray));
    if (pipe_stray != 0) begin
      fail($sformatf("%s: pass pipeline busy outside a run in %0d cycles", where, pipe_stray));
    end
    done_stray = 0;
    pipe_stray = 0;
  endtask

  // TEST STATE
  dba_model model;
  string    test_name;
  int       seed;
  int       errors = 0;
  longint   frame_n = 100;
  int       run_cycles;
  int       max_run_cycles = 0;
  int       free_words = 100000;
  int       obstacles = 0;
  int       pinned = 0;
  bit       pin_repeat = 0;  // let one allocation take several pinned grants

  task automatic fail(string msg);
    errors++;
    $display("ERROR: %s", msg);
    if (errors > 20) begin
      $display("FAIL %s: too many errors", test_name);
      $fatal(1);
    end
  endtask

  // CONFIGURATION HELPERS
  function automatic bit [63:0] profile(int guard, int pre, int delim);
    bit [63:0] v;
    v = '0;
    v[7:0] = guard[7:0];
    v[15:8] = pre[7:0];
    v[23:16] = delim[7:0];
    v[31:24] = 8'd80;
    v[39:32] = 8'd8;
    v[47:40] = 8'd40;
    return v;
  endfunction

  task automatic set_profiles(int ovh0, int ovh1, int ovh2, int ovh3);
    int ovh[4];
    int mx;
    ovh = '{ovh0, ovh1, ovh2, ovh3};
    mx  = 0;
    for (int p = 0; p < 4; p++) begin
      int g, pre, d;
      g = ovh[p] / 3;
      d = ovh[p] / 3;
      pre = ovh[p] - g - d;
      cfg_profiles[p*64+:64] = profile(g, pre, d);
      model.ovh_prof[p] = ovh[p];
      if (ovh[p] > mx) mx = ovh[p];
    end
    cfg_ovh_max   = mx[9:0];
    model.ovh_max = mx;
  endtask

  task automatic set_poll(int period, int limit, int words, int stale);
    cfg_poll_period = period[7:0];
    cfg_poll_limit = limit[7:0];
    cfg_poll_words = words[15:0];
    cfg_stale_frames = stale[7:0];
    model.poll_period = period;
    model.poll_limit = limit;
    model.poll_words = words;
    model.stale_frames = stale;
  endtask

  function automatic bit [127:0] sla_entry(bit en, int onu, longint fixed, longint assured,
                                           int maxr, int weight);
    bit [127:0] v;
    v = '0;
    v[22:0] = fixed[22:0];
    v[54:32] = assured[22:0];
    v[80:64] = maxr[16:0];
    v[95:88] = weight[7:0];
    v[103:96] = onu[7:0];
    v[127] = en;
    return v;
  endfunction

  function automatic bit [63:0] onu_entry(int mode, int prof, int first, int count);
    bit [63:0] v;
    v = '0;
    v[33:32] = mode[1:0];
    v[37:36] = prof[1:0];
    v[49:40] = first[9:0];
    v[60:56] = count[4:0];
    return v;
  endfunction

  task automatic clear_tables();
    foreach (sla_mem[a]) sla_mem[a] = '0;
    foreach (onu_mem[o]) onu_mem[o] = '0;
    grant_en = '0;
  endtask

  task automatic commit_tables();
    foreach (sla_mem[a]) model.sla[a] = sla_mem[a];
    foreach (onu_mem[o]) model.onu_tbl[o] = onu_mem[o];
    model.grant_en = grant_en;
  endtask

  // Report: sets the estimate and the last report frame, as pk_ctx would.
  task automatic report(int a, longint est, longint lrf);
    bit [127:0] v;
    v = ctx_mem[a];
    v[23:0] = est[23:0];
    v[39:24] = lrf[15:0];
    ctx_mem[a] = v;
    model.ctx[a] = v;
  endtask

  // RANDOM TABLES
  task automatic random_tables();
    int order[256];
    int next_alloc;
    int scale;
    clear_tables();
    foreach (order[i]) order[i] = i;
    order.shuffle();
    next_alloc = $urandom_range(0, 20);
    scale = $urandom_range(0, 3);
    foreach (order[i]) begin
      int o, count, prof;
      o = order[i];
      if ($urandom_range(0, 99) < 10) continue;
      count = ($urandom_range(0, 3) == 0) ? $urandom_range(0, 16) : $urandom_range(1, 5);
      if (next_alloc + count > 1024) count = 1024 - next_alloc;
      prof = $urandom_range(0, 3);
      onu_mem[o] = onu_entry(2, prof, next_alloc, count);
      grant_en[o] = ($urandom_range(0, 99) < 85);
      for (int k = 0; k < count; k++) begin
        int a;
        longint fixed, assured;
        a = next_alloc + k;
        fixed = ($urandom_range(0, 2) == 0) ? longint'($urandom_range(0, 64 * (40 << scale))) : 0;
        assured = ($urandom_range(0, 3) != 0) ? longint'($urandom_range(0, 64 * (150 << scale))) :
            0;
        sla_mem[a] = sla_entry(
            $urandom_range(
                0, 99
            ) < 90,
            o,
            fixed,
            assured,
            ($urandom_range(
                0, 3
            ) == 0) ? $urandom_range(
                0, 3000
            ) : $urandom_range(
                0, 131071
            ),
            ($urandom_range(
                0, 4
            ) == 0) ? 0 : $urandom_range(
                1, 255)
        );
      end
      next_alloc = next_alloc + count;
      if ($urandom_range(0, 3) == 0) next_alloc = next_alloc + $urandom_range(0, 4);
      if (next_alloc >= 1024) break;
    end
    commit_tables();
  endtask

  task automatic random_reports(int percent, int est_max);
    for (int a = 0; a < 1024; a++) begin
      if ($urandom_range(0, 99) < percent) begin
        longint est;
        longint lrf;
        est = ($urandom_range(0, 4) == 0) ? 0 : $urandom_range(0, est_max);
        if ($urandom_range(0, 19) == 0) est = $urandom_range(0, 24'hFF_FFFF);
        lrf = ($urandom_range(0, 9) == 0) ? frame_n - $urandom_range(0, 300) : frame_n;
        report(a, est, lrf);
      end
    end
  endtask

  // ONE RUN
  task automatic do_run();
    int         wait_cycles;
    int         start_cycle;
    int         cycle;
    int         nb;
    bit [127:0] dut_ctx;
    int         last_pin;
    check_strays($sformatf("before the run of frame %0d", frame_n));
    stale_seen = 0;
    cut_seen   = 0;
    done_seen  = 0;
    beats_seen.delete();

    // cutoff, report drain, capacity
    @(negedge clk);
    tb_frame  = frame_n[31:0];
    tb_mod3   = 2'(frame_n % 3);
    tb_cutoff = 1'b1;
    @(negedge clk);
    tb_cutoff = 1'b0;
    tb_frame  = tb_frame + $urandom_range(0, 1);
    repeat ($urandom_range(1, 12)) @(negedge clk);
    run_start = 1'b1;
    @(negedge clk);
    run_start   = 1'b0;

    // Pinned grants kept by the planner. Two slots owned by one allocation
    // give it two grants, which the model adds up.
    model.pin_words.delete();
    last_pin = -1;
    for (int k = 0; k < pinned && k < 32; k++) begin
      int a;
      int w;
      a = $urandom_range(0, 1023);
      if (pin_repeat && last_pin >= 0 && $urandom_range(0, 2) == 0) a = last_pin;
      else if (pin_repeat && model.pin_words.size() > 0 && $urandom_range(0, 2) == 0)
        void'(model.pin_words.first(a));
      else if (model.pin_words.exists(a)) continue;
      w = $urandom_range(1, 3000);
      if (model.pin_words.exists(a)) model.pin_words[a] += w;
      else model.pin_words[a] = w;
      if (pin_repeat && $urandom_range(0, 3) == 0) begin
        pin_kept_valid = 1'b0;
        @(negedge clk);
      end
      pin_kept_valid = 1'b1;
      pin_kept_alloc = a[9:0];
      pin_kept_words = 17'(w);
      last_pin = a;
      @(negedge clk);
    end
    pin_kept_valid = 1'b0;
    pin_kept_alloc = $urandom;
    pin_kept_words = $urandom;
    start_cycle = 0;
    repeat ($urandom_range(
        0, 8
    )) begin
      @(negedge clk);
      start_cycle++;
    end
    cap_valid = 1'b1;
    cap_free_words = free_words[16:0];
    cap_obstacles = obstacles[5:0];
    cap_pinned = pinned[5:0];
    @(negedge clk);
    cap_valid = 1'b0;
    cap_free_words = $urandom;
    cap_obstacles = $urandom;
    cap_pinned = $urandom;

    // watchdog on the run
    cycle = start_cycle + 1;
    while (done_seen == 0) begin
      @(negedge clk);
      cycle++;
      if (cycle > 6000) begin
        $display("FAIL %s: run did not finish within 6000 cycles (frame %0d)", test_name, frame_n);
        $fatal(1);
      end
    end
    run_cycles = cycle;
    if (cycle > max_run_cycles) max_run_cycles = cycle;
    @(negedge clk);
    if (dba_busy || ctx_active) fail("busy after dba_done");
    if (done_seen != 1) fail($sformatf("frame %0d: %0d dba_done pulses", frame_n, done_seen));

    // compare with the model
    model.run(frame_n, free_words, obstacles, pinned);
    $display(
        "frame %0d: %0d beats, %0d records, payload %0d, share %0d, stale %0d, cut %0d, %0d cycles",
        frame_n, beats_seen.size(), model.records, model.payload, model.share, stale_seen,
        cut_seen, run_cycles);
    nb = model.beats.size();
    if (beats_seen.size() != nb) begin
      fail($sformatf("frame %0d: %0d beats, model %0d", frame_n, beats_seen.size(), nb));
    end
    for (int i = 0; i < nb && i < beats_seen.size(); i++) begin
      beat_t e, g;
      e = model.beats[i];
      g = beats_seen[i];
      if (e != g) begin
        fail($sformatf(
             {
               "frame %0d beat %0d: onu %0d alloc %0d words %0d prof %0d f%0d l%0d, ",
               "model onu %0d alloc %0d words %0d prof %0d f%0d l%0d"
             },
             frame_n,
             i,
             g.onu,
             g.alloc,
             g.words,
             g.prof,
             g.first,
             g.last,
             e.onu,
             e.alloc,
             e.words,
             e.prof,
             e.first,
             e.last
             ));
        break;
      end
    end
    if (stale_seen != model.stale_count) begin
      fail($sformatf(
           "frame %0d: %0d stale events, model %0d", frame_n, stale_seen, model.stale_count));
    end
    if (cut_seen != int'(model.cut_any)) begin
      fail($sformatf("frame %0d: cut event %0d, model %0d", frame_n, cut_seen, model.cut_any));
    end
    if (int'(dut.rot_reg) != model.rot) begin
      fail($sformatf("frame %0d: rotation %0d, model %0d", frame_n, dut.rot_reg, model.rot));
    end
    if (dut.share_prev_reg != model.share_prev[34:0]) begin
      fail($sformatf(
           "frame %0d: share %0d, model %0d", frame_n, dut.share_prev_reg, model.share_prev));
    end
    for (int a = 0; a < 1024; a++) begin
      dut_ctx = ctx_mem[a];
      if (dut_ctx != model.ctx[a]) begin
        fail($sformatf("frame %0d: context %0d is %h, model %h", frame_n, a, dut_ctx, model.ctx[a]
             ));
        break;
      end
    end
  endtask

  // DIRECTED SETUPS
  task automatic one_alloc_per_onu(int n_onu, int prof);
    clear_tables();
    for (int o = 0; o < n_onu; o++) begin
      onu_mem[o]  = onu_entry(2, prof, o, 1);
      grant_en[o] = 1'b1;
    end
  endtask

  function automatic int onu_words(int o);
    int s;
    s = 0;
    foreach (beats_seen[i]) if (beats_seen[i].onu == o) s += beats_seen[i].words;
    return s;
  endfunction

  function automatic int total_words();
    int s;
    s = 0;
    foreach (beats_seen[i]) s += beats_seen[i].words;
    return s;
  endfunction

  // TESTS
  task automatic test_random();
    int frames;
    frames = 60;
    void'($value$plusargs("FRAMES=%d", frames));
    set_profiles($urandom_range(4, 300), $urandom_range(4, 300), $urandom_range(4, 765),
                 $urandom_range(4, 200));
    set_poll($urandom_range(0, 10), $urandom_range(0, 20), $urandom_range(0, 200), $urandom_range(
             0, 40));
    random_tables();
    for (int f = 0; f < frames; f++) begin
      if ($urandom_range(0, 9) == 0) random_tables();
      if ($urandom_range(0, 9) == 0) begin
        set_poll($urandom_range(0, 10), $urandom_range(0, 20), $urandom_range(0, 200),
                 $urandom_range(0, 40));
      end
      if ($urandom_range(0, 4) == 0) begin
        free_words = $urandom_range(20000, 100000);
        obstacles = $urandom_range(0, 40);
        pinned = $urandom_range(0, 40);
      end else begin
        free_words = 100000;
        obstacles = 0;
        pinned = 0;
      end
      random_reports($urandom_range(5, 100), ($urandom_range(0, 1) == 0) ? 2000 : 60000);
      do_run();
      frame_n += ($urandom_range(0, 7) == 0) ? $urandom_range(2, 200) : 1;
    end
  endtask

  task automatic test_sat64();
    set_profiles(128, 128, 128, 128);
    set_poll(0, 0, 0, 0);
    one_alloc_per_onu(64, 0);
    for (int o = 0; o < 64; o++) sla_mem[o] = sla_entry(1, o, 0, 64 * 500, 100000, 100);
    commit_tables();
    for (int f = 0; f < 20; f++) begin
      for (int a = 0; a < 64; a++) report(a, 1000000, frame_n);
      do_run();
      if (f >= 3 && total_words() < 88000) begin
        fail($sformatf("frame %0d: payload %0d words, below 88%%", frame_n, total_words()));
      end
      frame_n++;
    end
    $display("payload of the last frame: %0d words", total_words());
  endtask

  task automatic test_ovh_exceed();
    int served[256];
    int served_all;
    set_profiles(128, 128, 128, 128);
    set_poll(0, 0, 0, 0);
    one_alloc_per_onu(256, 0);
    for (int o = 0; o < 256; o++) begin
      if (o < 100) sla_mem[o] = sla_entry(1, o, 0, 64 * 700, 700, 0);
      else sla_mem[o] = sla_entry(1, o, 0, 0, 100000, 10);
    end
    commit_tables();
    foreach (served[o]) served[o] = 0;
    for (int f = 0; f < 12; f++) begin
      int surplus_onus;
      for (int a = 0; a < 256; a++) report(a, (a < 100) ? 700 : 500000, frame_n);
      do_run();
      surplus_onus = 0;
      for (int o = 100; o < 256; o++) begin
        if (onu_words(o) > 0) begin
          surplus_onus++;
          served[o]++;
        end
      end
      for (int o = 0; o < 100; o++) begin
        if (onu_words(o) != 700)
          fail($sformatf("frame %0d: assured ONU %0d got %0d", frame_n, o, onu_words(o)));
      end
      if (surplus_onus == 0) fail($sformatf("frame %0d: no surplus-only ONU served", frame_n));
      $display("frame %0d: %0d surplus-only ONUs served, next start %0d", frame_n, surplus_onus,
               model.rot);
      frame_n++;
    end
    served_all = 1;
    for (int o = 100; o < 256; o++) if (served[o] == 0) served_all = 0;
    if (!served_all) fail("some surplus-only ONU was never served in 12 frames");
  endtask

  task automatic test_zero_div();
    int zero_shares;
    real ratio[64];
    int sum[64];
    real lo, hi;
    set_profiles(128, 128, 128, 128);
    set_poll(0, 0, 0, 0);
    one_alloc_per_onu(64, 0);
    for (int o = 0; o < 64; o++) sla_mem[o] = sla_entry(1, o, 0, 0, 100000, 1 << (o % 4));
    commit_tables();
    zero_shares = 0;
    for (int f = 0; f < 8; f++) begin
      for (int a = 0; a < 64; a++) report(a, 100, frame_n);
      do_run();
      if (model.share == 0) zero_shares++;
      for (int o = 0; o < 64; o++) begin
        if (f > 0 && onu_words(o) != 100)
          fail($sformatf("frame %0d: light ONU %0d got %0d", frame_n, o, onu_words(o)));
      end
      frame_n++;
    end
    if (zero_shares == 0) fail("the light phase never had a zero divisor");
    foreach (sum[o]) sum[o] = 0;
    for (int f = 0; f < 30; f++) begin
      for (int a = 0; a < 64; a++) report(a, 1000000, frame_n);
      do_run();
      if (f >= 6) for (int o = 0; o < 64; o++) sum[o] += onu_words(o);
      frame_n++;
    end
    lo = 1.0e9;
    hi = 0.0;
    for (int o = 0; o < 64; o++) begin
      ratio[o] = real'(sum[o]) / real'(1 << (o % 4));
      if (ratio[o] < lo) lo = ratio[o];
      if (ratio[o] > hi) hi = ratio[o];
    end
    $display("words per weight over 24 heavy frames: %0.0f to %0.0f", lo, hi);
    if (hi > 1.2 * lo) fail("heavy-load grants do not follow the weights");
  endtask

  task automatic test_rec512();
    int rot_moves;
    int got[1024];
    int missed;
    set_profiles(128, 128, 128, 128);
    set_poll(0, 0, 0, 0);
    clear_tables();
    for (int o = 0; o < 64; o++) begin
      onu_mem[o]  = onu_entry(2, 0, o * 16, 16);
      grant_en[o] = 1'b1;
      for (int k = 0; k < 16; k++) sla_mem[o*16+k] = sla_entry(1, o, 0, 64 * 20, 100000, 1);
    end
    commit_tables();
    rot_moves = 0;
    foreach (got[a]) got[a] = 0;
    for (int f = 0; f < 12; f++) begin
      int prev_rot;
      int recs;
      prev_rot = model.rot;
      for (int a = 0; a < 1024; a++) report(a, 50000, frame_n);
      do_run();
      recs = 0;
      foreach (beats_seen[i]) begin
        if (beats_seen[i].words > 0) begin
          recs++;
          got[beats_seen[i].alloc]++;
        end
      end
      if (recs > 512) fail($sformatf("frame %0d: %0d grant records", frame_n, recs));
      if (model.rot != prev_rot) rot_moves++;
      $display("frame %0d: %0d records, next start %0d, run %0d cycles", frame_n, recs, model.rot,
               run_cycles);
      frame_n++;
    end
    missed = 0;
    foreach (got[a]) if (got[a] == 0) missed++;
    if (rot_moves < 10) fail("rotation did not move");
    if (missed != 0) fail($sformatf("%0d allocations never granted in 12 frames", missed));
    $display("run length with 1,024 backlogged allocations in 64 ONUs: %0d cycles from run_start",
             max_run_cycles);

    // same load spread over all 256 ONUs
    clear_tables();
    for (int o = 0; o < 256; o++) begin
      onu_mem[o]  = onu_entry(2, 0, o * 4, 4);
      grant_en[o] = 1'b1;
      for (int k = 0; k < 4; k++) sla_mem[o*4+k] = sla_entry(1, o, 0, 64 * 20, 100000, 1);
    end
    commit_tables();
    max_run_cycles = 0;
    for (int f = 0; f < 4; f++) begin
      for (int a = 0; a < 1024; a++) report(a, 50000, frame_n);
      do_run();
      frame_n++;
    end
    $display("run length with 1,024 backlogged allocations in 256 ONUs: %0d cycles from run_start",
             max_run_cycles);
  endtask

  task automatic test_zero_est_poll();
    int polled;
    set_profiles(64, 64, 64, 64);
    set_poll(4, 2, 32, 0);
    one_alloc_per_onu(8, 1);
    for (int o = 0; o < 8; o++) sla_mem[o] = sla_entry(1, o, 0, 64 * 100, 1000, 5);
    commit_tables();
    polled = 0;
    for (int f = 0; f < 12; f++) begin
      for (int a = 0; a < 8; a++) report(a, 0, frame_n);
      do_run();
      foreach (beats_seen[i]) if (beats_seen[i].words == 32) polled++;
      foreach (beats_seen[i]) begin
        if (beats_seen[i].words != 0 && beats_seen[i].words != 32) begin
          fail($sformatf(
               "frame %0d: idle allocation %0d got %0d words",
               frame_n,
               beats_seen[i].alloc,
               beats_seen[i].words
               ));
        end
      end
      frame_n++;
    end
    $display("%0d polling grants to zero-estimate allocations", polled);
    if (polled < 8 * 2) fail("zero-estimate allocations were not polled");
  endtask

  task automatic test_stale();
    int expected;
    set_profiles(64, 64, 64, 64);
    set_poll(0, 0, 0, 5);
    one_alloc_per_onu(16, 0);
    for (int o = 0; o < 16; o++) sla_mem[o] = sla_entry(1, o, 0, 64 * 10, 1000, 5);
    commit_tables();
    for (int f = 0; f < 6; f++) begin
      expected = 0;
      for (int a = 0; a < 16; a++) begin
        longint age;
        age = (a + f) % 9;
        report(a, (a % 3 == 0) ? 0 : 5000, frame_n - age);
        if (age > 5 && (a % 3 != 0)) expected++;
      end
      do_run();
      if (stale_seen != expected)
        fail($sformatf("frame %0d: %0d stale events, expected %0d", frame_n, stale_seen, expected));
      for (int a = 0; a < 16; a++) begin
        longint age;
        age = (a + f) % 9;
        if (age > 5 && ctx_mem[a][23:0] != 0)
          fail($sformatf("frame %0d: stale allocation %0d keeps estimate", frame_n, a));
      end
      frame_n++;
    end
  endtask

  task automatic test_capped();
    longint sum[64];
    real mean;
    set_profiles(128, 128, 128, 128);
    set_poll(0, 0, 0, 0);
    one_alloc_per_onu(64, 0);
    for (int o = 0; o < 64; o++) sla_mem[o] = sla_entry(1, o, 0, 0, (o == 10) ? 500 : 100000, 100);
    commit_tables();
    foreach (sum[o]) sum[o] = 0;
    for (int f = 0; f < 20; f++) begin
      for (int a = 0; a < 64; a++) report(a, 1000000, frame_n);
      do_run();
      if (onu_words(10) > 500)
        fail($sformatf("frame %0d: capped allocation got %0d", frame_n, onu_words(10)));
      if (f >= 4) for (int o = 0; o < 64; o++) sum[o] += onu_words(o);
      frame_n++;
    end
    mean = 0.0;
    for (int o = 0; o < 64; o++) if (o != 10 && o != 11) mean += real'(sum[o]) / 62.0;
    $display("neighbour of the capped allocation: %0d words, others %0.0f on average", sum[11],
             mean);
    if (real'(sum[11]) > 1.05 * mean)
      fail("the neighbour of the capped allocation got more than its share");
  endtask

  task automatic reset_dut();
    @(negedge clk);
    rst = 1'b1;
    repeat (4) @(negedge clk);
    rst = 1'b0;
    model = new();
    model.trace_alloc = trace_alloc;
    foreach (ctx_mem[a]) ctx_mem[a] = '0;
    while (!dba_init_done) @(negedge clk);
  endtask

  // Every case starts from reset so that the sweep starts at ONU 0.
  // Several pinned grants to one allocation, back to back and apart.
  task automatic test_pin_repeat();
    set_profiles(64, 96, 128, 200);
    set_poll(0, 0, 0, 0);
    random_tables();
    pin_repeat = 1;
    for (int f = 0; f < 30; f++) begin
      free_words = $urandom_range(40000, 100000);
      obstacles = $urandom_range(0, 8);
      pinned = $urandom_range(2, 32);
      random_reports($urandom_range(20, 100), 60000);
      do_run();
      frame_n++;
    end
  endtask

  task automatic test_cap_edges();
    int free_list  [7] = '{699, 700, 701, 1199, 1200, 1289, 1290};
    int expect_list[7] = '{540, 540, 501, 999, 1000, 1039, 1040};
    foreach (free_list[i]) begin
      reset_dut();
      set_profiles(100, 50, 100, 100);
      set_poll(0, 0, 0, 0);
      one_alloc_per_onu(3, 0);
      onu_mem[2] = onu_entry(2, 1, 2, 1);
      for (int o = 0; o < 3; o++)
      sla_mem[o] = sla_entry(1, o, 64 * ((o == 2) ? 40 : 500), 0, 1000, 0);
      commit_tables();
      free_words = free_list[i];
      do_run();
      if (total_words() != expect_list[i]) begin
        fail($sformatf(
             "capacity %0d: %0d words granted, expected %0d",
             free_words,
             total_words(),
             expect_list[i]
             ));
      end
      if (cut_seen != int'(expect_list[i] < 1040)) begin
        fail($sformatf("capacity %0d: cut event %0d", free_words, cut_seen));
      end
      frame_n++;
    end
  endtask

  // MAIN
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($value$plusargs("TRACE=%d", trace_alloc));
    void'($urandom(seed));
    model = new();
    model.trace_alloc = trace_alloc;
    foreach (ctx_mem[a]) ctx_mem[a] = '0;
    clear_tables();
    repeat (4) @(negedge clk);
    rst = 1'b0;
    while (!dba_init_done) begin
      @(negedge clk);
    end
    case (test_name)
      "random": test_random();
      "sat64": test_sat64();
      "ovh_exceed": test_ovh_exceed();
      "zero_div": test_zero_div();
      "rec512": test_rec512();
      "zero_est_poll": test_zero_est_poll();
      "stale": test_stale();
      "capped": test_capped();
      "cap_edges": test_cap_edges();
      "pin_repeat": test_pin_repeat();
      default: begin
        $display("FAIL %s: unknown test", test_name);
        $fatal(1);
      end
    endcase
    repeat (4) @(negedge clk);
    check_strays("after the last run");
    $display("longest run: %0d cycles", max_run_cycles);
    if (errors != 0) begin
      $display("FAIL %s: %0d errors", test_name, errors);
      $fatal(1);
    end
    $display("PASS %s", test_name);
    $finish;
  end

  // global watchdog
  initial begin
    #4000000;
    $display("FAIL %s: watchdog", test_name);
    $fatal(1);
  end

endmodule
