// Unit test of pk_mon and pk_ctx_arb against a transaction model of the monitor.
`timescale 1ns / 1ps
`include "pk_defs.vh"

module tb_mon;
  parameter int ROGUE_EN = 1;

  localparam longint FW = 100000;
  localparam int WINDOW = 512;
  localparam int MARGIN = (WINDOW + 31) / 32;  // words energy may lead or trail an extent
  localparam int THRESH = 16;
  localparam int SHIFT = 2;
  localparam int MISS_LIMIT = 3;
  localparam int FRAMES = 7;  // frames with bursts, from frame 1
  localparam int NONU = 8;
  localparam longint FEED_AHEAD = 3000;  // words a descriptor comes before its reset word
  localparam int QUIET = 40;  // cycles kept free of an ONU's measurements around its release

  // CLOCK AND TIME
  // Cycle p holds word 3p/2 (two words in even cycles), counted from the
  // first cycle after reset.
  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1 clk = ~clk;

  longint p = -1;

  function automatic longint lane0_of(longint c);
    return (c / 2) * 3 + (c % 2) * 2;
  endfunction
  function automatic bit two_of(longint c);
    return (c % 2) == 0;
  endfunction
  function automatic longint cycle_of(longint w);
    return (2 * w) / 3;
  endfunction
  function automatic logic [19:0] tw(longint w);
    return {3'(w / FW), 17'(w % FW)};
  endfunction

  // DUT SIGNALS
  logic [2:0] tb_l0_tag = '0, tb_l1_tag = '0;
  logic [16:0] tb_l0_word = '0, tb_l1_word = '0;
  logic tb_l1_valid = 1'b0;
  logic tb_slip = 1'b0;
  logic phy_meas_valid = 1'b0;
  logic [16:0] phy_meas_word = '0;
  logic [4:0] phy_meas_bit = '0;
  logic [1:0] phy_energy = '0;
  logic exp_valid = 1'b0;
  logic [`PK_BURST_W-1:0] exp_data = '0;
  logic [2:0] exp_tag = '0;
  logic [1:0] exp_slot = '0;
  logic mon_init_done;
  logic mon_ctx_valid, mon_ctx_ready, mon_ctx_rvalid;
  logic [7:0] mon_ctx_addr;
  logic [2:0] mon_ctx_code;
  logic [63:0] mon_ctx_arg, mon_ctx_rdata;
  logic range_valid = 1'b0, range_ready, range_rvalid;
  logic [7:0] range_addr = '0;
  logic [2:0] range_code = '0;
  logic [63:0] range_arg = '0, range_rdata;
  logic onu_valid, onu_ready = 1'b0, onu_rvalid = 1'b0;
  logic [7:0] onu_addr;
  logic [2:0] onu_code;
  logic [63:0] onu_arg, onu_rdata = '0;
  logic mon_eqd_valid, mon_eqd_ready = 1'b0;
  logic [7:0] mon_eqd_onu;
  logic [21:0] mon_eqd_value;
  logic eqd_done_valid = 1'b0;
  logic [7:0] eqd_done_onu = '0;
  logic mon_suspend_valid;
  logic [7:0] mon_suspend_onu;
  logic [1:0] mon_suspend_cause;
  logic rx_valid;
  logic [7:0] rx_onu;
  logic [2:0] rx_tag;
  logic [1:0] rx_slot;
  logic [9:0] rx_first;
  logic [4:0] rx_count;
  logic ev_mon_unmatched, ev_mon_missing, ev_mon_suspend;
  logic [1:0] ev_rogue;
  logic [31:0] rogue_frame_count;

  pk_mon #(
      .ROGUE_EN(ROGUE_EN)
  ) dut (
      .clk              (clk),
      .rst              (rst),
      .mon_init_done    (mon_init_done),
      .tb_l0_tag        (tb_l0_tag),
      .tb_l0_word       (tb_l0_word),
      .tb_l1_valid      (tb_l1_valid),
      .tb_l1_tag        (tb_l1_tag),
      .tb_l1_word       (tb_l1_word),
      .tb_slip          (tb_slip),
      .phy_meas_valid   (phy_meas_valid),
      .phy_meas_word    (phy_meas_word),
      .phy_meas_bit     (phy_meas_bit),
      .phy_energy       (phy_energy),
      .exp_valid        (exp_valid),
      .exp_data         (exp_data),
      .exp_tag          (exp_tag),
      .exp_slot         (exp_slot),
      .cfg_drift_window (16'(WINDOW)),
      .cfg_drift_thresh (16'(THRESH)),
      .cfg_drift_shift  (4'(SHIFT)),
      .cfg_miss_limit   (8'(MISS_LIMIT)),
      .ctx_op_valid     (mon_ctx_valid),
      .ctx_op_ready     (mon_ctx_ready),
      .ctx_op_addr      (mon_ctx_addr),
      .ctx_op_code      (mon_ctx_code),
      .ctx_op_arg       (mon_ctx_arg),
      .ctx_op_rvalid    (mon_ctx_rvalid),
      .ctx_op_rdata     (mon_ctx_rdata),
      .mon_eqd_valid    (mon_eqd_valid),
      .mon_eqd_ready    (mon_eqd_ready),
      .mon_eqd_onu      (mon_eqd_onu),
      .mon_eqd_value    (mon_eqd_value),
      .eqd_done_valid   (eqd_done_valid),
      .eqd_done_onu     (eqd_done_onu),
      .mon_suspend_valid(mon_suspend_valid),
      .mon_suspend_onu  (mon_suspend_onu),
      .mon_suspend_cause(mon_suspend_cause),
      .rx_valid         (rx_valid),
      .rx_onu           (rx_onu),
      .rx_tag           (rx_tag),
      .rx_slot          (rx_slot),
      .rx_first         (rx_first),
      .rx_count         (rx_count),
      .ev_mon_unmatched (ev_mon_unmatched),
      .ev_mon_missing   (ev_mon_missing),
      .ev_mon_suspend   (ev_mon_suspend),
      .ev_rogue         (ev_rogue),
      .rogue_frame_count(rogue_frame_count)
  );

  pk_ctx_arb arb (
      .clk            (clk),
      .rst            (rst),
      .range_op_valid (range_valid),
      .range_op_ready (range_ready),
      .range_op_addr  (range_addr),
      .range_op_code  (range_code),
      .range_op_arg   (range_arg),
      .range_op_rvalid(range_rvalid),
      .range_op_rdata (range_rdata),
      .mon_op_valid   (mon_ctx_valid),
      .mon_op_ready   (mon_ctx_ready),
      .mon_op_addr    (mon_ctx_addr),
      .mon_op_code    (mon_ctx_code),
      .mon_op_arg     (mon_ctx_arg),
      .mon_op_rvalid  (mon_ctx_rvalid),
      .mon_op_rdata   (mon_ctx_rdata),
      .onu_op_valid   (onu_valid),
      .onu_op_ready   (onu_ready),
      .onu_op_addr    (onu_addr),
      .onu_op_code    (onu_code),
      .onu_op_arg     (onu_arg),
      .onu_op_rvalid  (onu_rvalid),
      .onu_op_rdata   (onu_rdata)
  );

  // ONU CONTEXT
  // Ops act in the order taken and answer four cycles later, as the
  // read-modify-write pipeline with its forwarding does.
  logic [63:0] ctx_mem[256];
  logic [63:0] mon_result;
  logic [63:0] answer_pipe[4];
  bit answer_valid[4];

  pk_mon_op u_op (
      .entry (ctx_mem[onu_addr]),
      .arg   (onu_arg),
      .result(mon_result)
  );

  int fails = 0;
  task automatic fail(string msg);
    fails++;
    if (fails < 40) $display("ERROR cycle %0d: %s", p, msg);
  endtask

  // MODEL STATE
  typedef struct {
    longint r, o, c, d, x, last;
    int onu, kind, frame, first, count;
    bit taken, decided, dropped;
    bit split;  // window of two parts, the second in the next frame
    bit head_fed;
  } burst_t;
  burst_t bursts[$];

  typedef struct {
    longint cycle;
    longint word;
    int bitpos;
  } meas_t;
  meas_t meas_at[longint];  // by input cycle

  int role[NONU];
  int onu_id[NONU];
  longint eqd_applied[NONU][int];  // EqD the ONU applies, by frame from which it holds
  int ideal_drift[NONU];  // bits the ideal EqD has moved
  int sum[NONU], count[NONU], run[NONU];
  bit held[NONU];
  longint eqd_ctx[NONU];
  longint range_eqd[256];

  typedef struct {
    int onu;
    int tag;
    int slot;
    int first;
    int count;
  } rx_t;
  rx_t exp_rx[$];
  int exp_susp_window[$];
  int exp_susp_missing[$];
  typedef struct {
    int onu;
    longint value;
  } corr_t;
  corr_t exp_corr[$];
  longint exp_unmatched = 0, exp_missing = 0, exp_rogue = 0;
  longint got_unmatched = 0, got_missing = 0, got_rogue = 0, got_rx = 0, got_corr = 0;
  longint got_susp = 0;
  longint rogue_by_frame[int];
  longint range_expect[$];
  longint slip_cycle = -1;
  longint releases = 0;
  longint window_hits = 0, dropped_fed = 0, crossing_hits = 0;
  longint split_head_hits = 0, split_tail_hits = 0;
  longint carry_pos = 0;  // first word free after a window of two parts
  longint lead_words = 0;  // energy words covered only by the drift margin
  longint trail_words = 0;

  function automatic int index_of(int onu);
    for (int i = 0; i < NONU; i++) if (onu_id[i] == onu) return i;
    return -1;
  endfunction

  function automatic longint eqd_for_frame(int i, int frame);
    longint e = eqd_applied[i][0];
    foreach (eqd_applied[i][f]) if (f <= frame) e = eqd_applied[i][f];
    return e;
  endfunction

  // SCHEDULE
  task automatic add_burst(longint s, longint len, int onu, int kind, int frame, int rl, int ol,
                           int cl);
    burst_t b;
    b.d = s + 24;
    b.r = b.d - rl;
    b.o = b.d - ol;
    b.c = b.d + cl;
    b.last = s + len - 1;
    b.x = (b.last > b.c) ? b.last : b.c;
    b.onu = onu;
    b.kind = kind;
    b.frame = frame;
    b.first = $urandom_range(0, 500);
    b.count = $urandom_range(1, 16);
    b.taken = 0;
    b.decided = 0;
    b.dropped = 0;
    b.split = 0;
    b.head_fed = 0;
    if (kind >= 2) begin
      b.r = s;
      b.o = s;
      b.d = s + 100;
      b.c = s + len - 1;
      b.last = s + len - 1;
      b.x = b.c;
    end
    bursts.push_back(b);
  endtask

  task automatic plan_frames(int first_frame, int last_frame);
    for (int f = first_frame; f <= last_frame; f++) begin
      longint pos = longint'(f) * FW + $urandom_range(0, 100);
      longint split_start = longint'(f + 1) * FW - $urandom_range(600, 4000);
      if (pos < carry_pos) pos = carry_pos;
      while (pos < longint'(f + 1) * FW - 4500) begin
        int pick = $urandom_range(0, 99);
        int i = $urandom_range(0, NONU - 1);
        int rl = 40 + 20 * $urandom_range(0, 5);
        int ol = 24 + 8 * $urandom_range(0, 3);
        int cl = 40 + 20 * $urandom_range(0, 5);
        if (pick < 6) begin
          // a window of ranging or discovery
          add_burst(pos, 2000, onu_id[i], 2 + $urandom_range(0, 1), f, 0, 0, 0);
          pos += 2000 + $urandom_range(0, 300);
        end else if (pick < 14) begin
          // a short burst whose lock window overlaps the next one's
          add_burst(pos, 40, onu_id[i], 0, f, 60, 30, 60);
          pos += 40;
          i = $urandom_range(0, NONU - 1);
          add_burst(pos, 600, onu_id[i], 1, f, 60, 30, 60);
          pos += 600 + $urandom_range(0, 200);
        end else begin
          longint len = $urandom_range(300, 4000);
          add_burst(pos, len, onu_id[i], $urandom_range(0, 1), f, rl, ol, cl);
          pos += len + $urandom_range(0, 300);
        end
      end
      if (f % 2 == 0 && f < FRAMES) begin
        // a window of two parts, fed as one descriptor for each frame
        longint len;
        if (split_start < pos) split_start = pos;
        len = longint'(f + 1) * FW - split_start + $urandom_range(400, 3000);
        add_burst(split_start, len, onu_id[$urandom_range(0, NONU - 1)], 2 + $urandom_range(0, 1),
                  f, 0, 0, 0);
        bursts[bursts.size()-1].split = 1;
        carry_pos = split_start + len + $urandom_range(0, 300);
      end else begin
        // a burst whose lock window closes in the next frame
        longint s = longint'(f + 1) * FW - 60;
        if (s > pos) add_burst(s, 60, onu_id[$urandom_range(0, NONU - 1)], 0, f, 80, 24, 100);
      end
    end
  endtask

  // Arrival of a burst's delimiter, or none, by the role of its ONU.
  task automatic plan_arrival(int k);
    burst_t b = bursts[k];
    int i = index_of(b.onu);
    int err;
    longint bits;
    longint c;
    meas_t m;
    if (b.kind >= 2) begin
      // answers on each side of the frame end of a window of two parts, often
      // on the words next to it
      if (b.split) begin
        longint boundary = longint'(b.frame + 1) * FW;
        m.bitpos = $urandom_range(0, 31);
        if ($urandom_range(0, 1) == 0) m.word = boundary - 1 - $urandom_range(0, 3);
        else m.word = $urandom_range(int'(b.o - b.r), int'(boundary - 1 - b.r)) + b.r;
        schedule(m);
        if ($urandom_range(0, 1) == 0) m.word = boundary + $urandom_range(0, 3);
        else m.word = $urandom_range(int'(boundary - b.r), int'(b.c - b.r)) + b.r;
        schedule(m);
      end
      // a few answers anywhere in the window
      repeat ($urandom_range(0, 3)) begin
        m.word = $urandom_range(int'(b.o - b.r), int'(b.c - b.r)) + b.r;
        m.bitpos = $urandom_range(0, 31);
        schedule(m);
      end
      return;
    end
    case (role[i])
      1: begin
        ideal_drift[i] -= 6;
        err = $urandom_range(0, 8) - 4;
      end
      2: err = -40 + $urandom_range(0, 8) - 4;
      3: if (b.frame >= 2) return;
      else err = 0;
      4: err = ($urandom_range(0, 9) == 0) ? 700 + $urandom_range(0, 100) : $urandom_range(0, 20) - 10;
      5: if ($urandom_range(0, 9) < 3) return;
      else err = $urandom_range(0, 20) - 10;
      default: err = $urandom_range(0, 24) - 12;
    endcase
    err += int'(eqd_for_frame(i, b.frame) - eqd_applied[i][0]) - ideal_drift[i];
    bits = 32 * b.d + err;
    m.word = bits / 32;
    m.bitpos = int'(bits % 32);
    schedule(m);
    // now and then a second delimiter in the same window
    if ($urandom_range(0, 19) == 0) begin
      m.word = $urandom_range(int'(b.o - b.r), int'(b.c - b.r)) + b.r;
      schedule(m);
    end
  endtask

  task automatic schedule(meas_t m);
    longint c = cycle_of(m.word) + $urandom_range(0, 256);
    while (meas_at.exists(c) && c > cycle_of(m.word)) c--;
    while (meas_at.exists(c)) c++;
    if (c > cycle_of(m.word) + 256) return;
    m.cycle = c;
    meas_at[c] = m;
  endtask

  // Stray delimiters outside every lock window.
  task automatic plan_strays(longint from_word, longint to_word);
    repeat (40) begin
      meas_t m;
      bit covered;
      m.word = from_word + longint'($urandom_range(0, 32'(to_word - from_word)));
      m.bitpos = $urandom_range(0, 31);
      covered = 0;
      foreach (bursts[k]) if (m.word + 1 >= bursts[k].o && m.word - 1 <= bursts[k].c) covered = 1;
      if (!covered) schedule(m);
    end
  endtask

  // MODEL EVENTS
  function automatic void model_match(int k, meas_t m);
    int i = index_of(bursts[k].onu);
    longint err = 32 * (m.word - bursts[k].d) + m.bitpos;
    rx_t rx;
    if (bursts[k].kind >= 2) begin
      window_hits++;
      if (bursts[k].split && m.word < longint'(bursts[k].frame + 1) * FW) split_head_hits++;
      else if (bursts[k].split) split_tail_hits++;
      return;
    end
    if (bursts[k].c / FW != bursts[k].frame) crossing_hits++;
    bursts[k].taken = 1;
    rx.onu = bursts[k].onu;
    rx.tag = bursts[k].frame % 8;
    rx.slot = bursts[k].frame % 4;
    rx.first = bursts[k].first;
    rx.count = bursts[k].count;
    exp_rx.push_back(rx);
    run[i] = 0;
    if (err > WINDOW || err < -WINDOW) begin
      exp_susp_window.push_back(bursts[k].onu);
      return;
    end
    if (held[i]) return;
    sum[i] = int'(16'(sum[i] + int'(err)));
    count[i]++;
    if (count[i] == (1 << SHIFT)) begin
      int mean = int'($signed(16'(sum[i])) >>> SHIFT);
      if (mean > THRESH || mean < -THRESH) begin
        corr_t c;
        longint v = eqd_ctx[i] - mean;
        c.onu = bursts[k].onu;
        c.value = (v < 0) ? 0 : ((v > 4194303) ? 4194303 : v);
        exp_corr.push_back(c);
        held[i] = 1;
      end
      sum[i]   = 0;
      count[i] = 0;
    end
  endfunction

  function automatic void model_miss(int k);
    int i = index_of(bursts[k].onu);
    if (bursts[k].kind >= 2 || bursts[k].taken) return;
    exp_missing++;
    if (run[i] < 255) run[i]++;
    if (run[i] == MISS_LIMIT) exp_susp_missing.push_back(bursts[k].onu);
  endfunction

  // The model runs each input cycle c: decisions first, then the measurement.
  // Bursts are in time order, so both scans start at the oldest live one.
  int decide_from = 0;
  int rogue_from = 0;

  function automatic void model_cycle(longint c);
    longint l0 = lane0_of(c);
    while (decide_from < bursts.size() && (bursts[decide_from].dropped ||
           bursts[decide_from].decided))
      decide_from++;
    for (int k = decide_from; k < bursts.size() && bursts[k].c + 384 < l0; k++) begin
      if (!bursts[k].dropped && !bursts[k].decided) begin
        bursts[k].decided = 1;
        model_miss(k);
      end
    end
    if (meas_at.exists(c)) begin
      meas_t m = meas_at[c];
      int hit = -1;
      for (int k = decide_from; k < bursts.size() && bursts[k].o <= m.word + 1000; k++) begin
        if (hit < 0 && !bursts[k].dropped && !bursts[k].decided && m.word >= bursts[k].o &&
            m.word <= bursts[k].c && (bursts[k].kind >= 2 || !bursts[k].taken))
          hit = k;
      end
      if (hit < 0) exp_unmatched++;
      else model_match(hit, m);
    end
  endfunction

  function automatic bit rogue_word(longint w);
    bit leading = 0, trailing = 0;
    while (rogue_from < bursts.size() && bursts[rogue_from].x < w - 5000) rogue_from++;
    for (int k = rogue_from; k < bursts.size() && bursts[k].r <= w + 5000; k++) begin
      if (bursts[k].dropped || w < bursts[k].r - MARGIN) continue;
      if (w >= bursts[k].r && w <= bursts[k].x) return 0;
      if (w < bursts[k].r) leading = 1;
      if (w > bursts[k].x && w <= bursts[k].x + MARGIN) trailing = 1;
    end
    if (leading) lead_words++;
    else if (trailing) trail_words++;
    return !(leading || trailing);
  endfunction

  // RELEASES
  // A correction is applied from a later frame. Its EqD is written first,
  // then the release comes at that frame's start, away from the ONU's own
  // measurements.
  typedef struct {
    longint cycle;
    int onu;
  } release_t;
  release_t releases_due[$];

  function automatic bit near_measurement(int onu, longint c);
    for (longint q = c - QUIET; q <= c + QUIET; q++) begin
      if (meas_at.exists(q)) begin
        foreach (bursts[k]) begin
          if (bursts[k].onu == onu && meas_at[q].word >= bursts[k].o &&
              meas_at[q].word <= bursts[k].c)
            return 1;
        end
      end
    end
    return 0;
  endfunction

  task automatic accept_correction(int onu, longint value);
    int i = index_of(onu);
    int frame = int'(lane0_of(p) / FW) + 2;
    release_t r;
    eqd_applied[i][frame] = value;
    range_ops.push_back({8'(onu), 3'd4, 64'(value)});
    r.cycle = cycle_of(longint'(frame) * FW) + 5;
    while (near_measurement(onu, r.cycle)) r.cycle += 3 * QUIET;
    r.onu = onu;
    releases_due.push_back(r);
  endtask

  // RANGE CLIENT
  // SET_EQD and READ ops of its own, checked for routing and order.
  logic [74:0] range_ops[$];

  always @(posedge clk) begin
    if (rst) begin
      range_valid <= 1'b0;
    end else begin
      if (range_valid && range_ready) range_valid <= 1'b0;
      if ((!range_valid || range_ready) && range_ops.size() > 0 && $urandom_range(0, 3) != 0)
      begin
        automatic logic [74:0] op = range_ops.pop_front();
        range_valid <= 1'b1;
        range_addr  <= op[74:67];
        range_code  <= op[66:64];
        range_arg   <= op[63:0];
        if (op[66:64] == 3'd4) range_eqd[op[74:67]] = op[21:0];
        range_expect.push_back(op[66:64] == 3'd4 ? op[21:0] : range_eqd[op[74:67]]);
      end
    end
  end

  always @(posedge clk) begin
    if (!rst && range_rvalid) begin
      if (range_expect.size() == 0) fail("answer to the ranging client that it never asked for");
      else begin
        automatic longint e = range_expect.pop_front();
        if (range_rdata[21:0] != 22'(e))
          fail($sformatf("ranging client got EqD %0d, expected %0d", range_rdata[21:0], e));
      end
    end
  end

  // CONTEXT MODEL
  always @(posedge clk) begin
    onu_ready <= ($urandom_range(0, 9) != 0);
    for (int s = 3; s > 0; s--) begin
      answer_pipe[s]  <= answer_pipe[s-1];
      answer_valid[s] <= answer_valid[s-1];
    end
    answer_valid[0] <= 1'b0;
    if (!rst && onu_valid && onu_ready) begin
      automatic logic [63:0] entry = ctx_mem[onu_addr];
      case (onu_code)
        3'd2: entry = onu_arg;
        3'd4: entry[21:0] = onu_arg[21:0];
        3'd7: entry = mon_result;
        default: ;
      endcase
      ctx_mem[onu_addr] = entry;
      answer_pipe[0]  <= entry;
      answer_valid[0] <= 1'b1;
    end
    onu_rvalid <= answer_valid[3] && !rst;
    onu_rdata  <= answer_pipe[3];
  end

  // DRIVE
  int next_feed = 0;
  bit stop_feed = 0;
  bit settle = 0;

  always @(posedge clk) begin
    if (!rst) begin
      automatic longint c = p + 1;
      automatic longint l0 = lane0_of(c);
      p <= c;

      // time of the cycle
      tb_l0_tag  <= tw(l0)[19:17];
      tb_l0_word <= tw(l0)[16:0];
      tb_l1_valid <= two_of(c);
      tb_l1_tag  <= tw(l0 + 1)[19:17];
      tb_l1_word <= tw(l0 + 1)[16:0];
      tb_slip    <= (c == slip_cycle);
      if (c == slip_cycle - 1) begin
        for (int k = 0; k < next_feed; k++) begin
          if (!bursts[k].decided) begin
            bursts[k].dropped = 1;
            dropped_fed++;
          end
        end
      end
      stop_feed = (c >= slip_cycle - 2) && (c <= slip_cycle + 2);

      // expected bursts, ahead of their reset words
      exp_valid <= 1'b0;
      if (!stop_feed && next_feed < bursts.size() && bursts[next_feed].r - FEED_AHEAD <= l0) begin
        automatic burst_t b = bursts[next_feed];
        automatic bit second = b.split && b.head_fed;
        automatic int frame = second ? b.frame + 1 : b.frame;
        automatic longint base = longint'(frame) * FW;
        automatic logic [`PK_BURST_W-1:0] desc = '0;
        desc[`PK_BD_RESET] = 18'(b.r - base);
        desc[`PK_BD_OPEN]  = 18'(b.o - base);
        desc[`PK_BD_CLOSE] = 18'(b.c - base);
        desc[`PK_BD_PROF]  = 2'($urandom_range(0, 3));
        desc[`PK_BD_ONU]   = 8'(b.onu);
        desc[`PK_BD_DELIM] = 18'(b.d - base);
        desc[`PK_BD_FIRST] = 10'(b.first);
        desc[`PK_BD_COUNT] = 5'(b.count);
        desc[`PK_BD_KIND]  = 2'(b.kind);
        desc[`PK_BD_LAST]  = 18'(b.last - base);
        // The first part runs to the frame end without a close, the second
        // from word 0 without a reset or open.
        if (b.split && !second) begin
          desc[`PK_BD_CLOSE] = `PK_BD_NONE;
          desc[`PK_BD_LAST]  = 18'(FW - 1);
        end
        if (second) begin
          desc[`PK_BD_RESET] = `PK_BD_NONE;
          desc[`PK_BD_OPEN]  = `PK_BD_NONE;
          desc[`PK_BD_DELIM] = 18'd100;
        end
        exp_valid <= 1'b1;
        exp_data  <= desc;
        exp_tag   <= 3'(frame);
        exp_slot  <= 2'(frame);
        if (b.split && !second) begin
          bursts[next_feed].head_fed = 1;
        end else begin
          plan_arrival(next_feed);
          next_feed++;
        end
      end

      // the model acts on the inputs of this cycle
      model_cycle(c);

      phy_meas_valid <= meas_at.exists(c);
      if (meas_at.exists(c)) begin
        phy_meas_word <= 17'(meas_at[c].word % FW);
        phy_meas_bit  <= 5'(meas_at[c].bitpos);
      end

      // energy now and then, inside bursts and outside
      begin
        automatic logic [1:0] e = 2'($urandom_range(0, 3)) & {$urandom_range(0, 15) == 0,
                                                     $urandom_range(0, 15) == 0} & {2{!settle}};
        phy_energy <= e;
        if (e[0] && rogue_word(l0)) begin
          exp_rogue++;
          rogue_by_frame[int'(l0 / FW)]++;
        end
        if (e[1] && two_of(c) && rogue_word(l0 + 1)) begin
          exp_rogue++;
          rogue_by_frame[int'((l0 + 1) / FW)]++;
        end
      end

      // releases due
      eqd_done_valid <= 1'b0;
      if (releases_due.size() > 0 && releases_due[0].cycle <= c) begin
        automatic release_t r = releases_due.pop_front();
        automatic int i = index_of(r.onu);
        eqd_done_valid <= 1'b1;
        eqd_done_onu <= 8'(r.onu);
        held[i] = 0;
        sum[i] = 0;
        count[i] = 0;
        eqd_ctx[i] = eqd_applied[i][int'(lane0_of(r.cycle) / FW)];
        releases++;
      end
    end
  end

  // CHECKS
  always @(posedge clk) begin
    if (!rst) begin
      mon_eqd_ready <= ($urandom_range(0, 3) != 0);
      if (rx_valid) begin
        got_rx++;
        if (exp_rx.size() == 0) fail($sformatf("received burst of ONU %0d not expected", rx_onu));
        else begin
          automatic rx_t e = exp_rx.pop_front();
          if (rx_onu != 8'(e.onu) || rx_tag != 3'(e.tag) || rx_slot != 2'(e.slot) ||
              rx_first != 10'(e.first) || rx_count != 5'(e.count))
            fail($sformatf("received burst ONU %0d tag %0d slot %0d first %0d count %0d, expected %0d %0d %0d %0d %0d",
                 rx_onu, rx_tag, rx_slot, rx_first, rx_count, e.onu, e.tag, e.slot, e.first,
                 e.count));
        end
      end
      if (ev_mon_unmatched) got_unmatched++;
      if (ev_mon_missing) got_missing++;
      got_rogue += ev_rogue;
      if (ev_mon_suspend != mon_suspend_valid) fail("suspension event and pulse differ");
      if (mon_suspend_valid) begin
        got_susp++;
        if (mon_suspend_cause == 2'd1) begin
          if (exp_susp_window.size() == 0 || exp_susp_window[0] != int'(mon_suspend_onu))
            fail($sformatf("window suspension of ONU %0d not expected", mon_suspend_onu));
          else void'(exp_susp_window.pop_front());
        end else if (mon_suspend_cause == 2'd2) begin
          if (exp_susp_missing.size() == 0 || exp_susp_missing[0] != int'(mon_suspend_onu))
            fail($sformatf("missing-run suspension of ONU %0d not expected", mon_suspend_onu));
          else void'(exp_susp_missing.pop_front());
        end else fail($sformatf("suspension cause %0d", mon_suspend_cause));
      end
      if (mon_eqd_valid && mon_eqd_ready) begin
        got_corr++;
        if (exp_corr.size() == 0)
          fail($sformatf("correction of ONU %0d to %0d not expected", mon_eqd_onu, mon_eqd_value));
        else begin
          automatic corr_t e = exp_corr.pop_front();
          if (mon_eqd_onu != 8'(e.onu) || mon_eqd_value != 22'(e.value))
            fail($sformatf("correction ONU %0d EqD %0d, expected ONU %0d EqD %0d", mon_eqd_onu,
                           mon_eqd_value, e.onu, e.value));
        end
        accept_correction(mon_eqd_onu, mon_eqd_value);
      end

      // rogue words of the frame that ended, a few cycles after its end
      if (ROGUE_EN == 0) begin
        if (ev_rogue != 2'd0 || rogue_frame_count != 32'd0) fail("rogue counts without ROGUE_EN");
      end else if (p > 100 && cycle_of((lane0_of(p) / FW) * FW) == p - 10) begin
        automatic int f = int'(lane0_of(p) / FW) - 1;
        automatic longint e = rogue_by_frame.exists(f) ? rogue_by_frame[f] : 0;
        if (rogue_frame_count != 32'(e))
          fail($sformatf("ROGUE_FRAME of frame %0d is %0d, expected %0d", f, rogue_frame_count,
                         e));
      end
    end
  end

  // SEQUENCE
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int i = 0; i < 256; i++) ctx_mem[i] = {$urandom, $urandom};
    for (int i = 0; i < NONU; i++) begin
      bit fresh;
      do begin
        onu_id[i] = $urandom_range(0, 127);
        fresh = 1;
        for (int j = 0; j < i; j++) if (onu_id[j] == onu_id[i]) fresh = 0;
      end while (!fresh);
      role[i] = i;
      eqd_applied[i][0] = $urandom_range(100000, 200000);
      eqd_ctx[i] = eqd_applied[i][0];
      ideal_drift[i] = 0;
    end
    plan_frames(1, FRAMES);

    // A slip in frame FRAMES + 2 drops the bursts already fed after it, and
    // the frame after next is monitored as usual.
    slip_cycle = cycle_of(longint'(FRAMES + 2) * FW + 30000);
    begin
      automatic longint pos = longint'(FRAMES + 2) * FW + 30400;
      while (pos < longint'(FRAMES + 2) * FW + 50000) begin
        automatic longint len = $urandom_range(300, 2000);
        add_burst(pos, len, onu_id[$urandom_range(0, NONU - 1)], 0, FRAMES + 2, 60, 30, 60);
        pos += len + $urandom_range(0, 300);
      end
    end
    plan_frames(FRAMES + 3, FRAMES + 3);
    plan_strays(FW, longint'(FRAMES + 4) * FW);

    repeat (5) @(posedge clk);
    rst <= 1'b0;

    // zero the monitor fields, as the context sweep does, and set each EqD
    for (int i = 0; i < 256; i++) range_ops.push_back({8'(i), 3'd2, 64'd0});
    for (int i = 0; i < NONU; i++) range_ops.push_back({8'(onu_id[i]), 3'd4, 64'(eqd_ctx[i])});
    for (int i = 0; i < 256; i++) range_eqd[i] = 0;

    // ranging traffic of its own on ONUs the monitor never sees
    fork
      forever begin
        repeat ($urandom_range(20, 400)) @(posedge clk);
        if (!settle)
          range_ops.push_back({8'($urandom_range(200, 255)), 3'($urandom_range(0, 1) ? 4 : 3),
                               64'($urandom)});
      end
    join_none

    wait (p == cycle_of(longint'(FRAMES + 4) * FW + 2000));

    // settle
    settle = 1;
    repeat (400) @(posedge clk);
    if (exp_rx.size() != 0) fail($sformatf("%0d received bursts never reported", exp_rx.size()));
    if (exp_corr.size() != 0) fail($sformatf("%0d corrections never made", exp_corr.size()));
    if (exp_susp_window.size() != 0 || exp_susp_missing.size() != 0)
      fail($sformatf("%0d suspensions never made", exp_susp_window.size() + exp_susp_missing.size()));
    if (got_unmatched != exp_unmatched)
      fail($sformatf("unmatched %0d, expected %0d", got_unmatched, exp_unmatched));
    if (got_missing != exp_missing)
      fail($sformatf("missing %0d, expected %0d", got_missing, exp_missing));
    if (ROGUE_EN != 0 && got_rogue != exp_rogue)
      fail($sformatf("rogue words %0d, expected %0d", got_rogue, exp_rogue));
    if (range_expect.size() != 0) fail("ranging client answers missing");
    $display("bursts %0d received %0d unmatched %0d missing %0d suspensions %0d corrections %0d releases %0d rogue %0d",
             bursts.size(), got_rx, got_unmatched, got_missing, got_susp, got_corr, releases,
             got_rogue);
    $display("window answers %0d, bursts received across a frame end %0d, bursts lost to the slip %0d",
             window_hits, crossing_hits, dropped_fed);
    $display("answers in windows of two parts %0d before the frame end, %0d after it",
             split_head_hits, split_tail_hits);
    if (got_corr == 0 || got_susp == 0 || got_missing == 0 || got_unmatched == 0 || got_rx == 0 ||
        releases == 0 || window_hits == 0 || crossing_hits == 0 || dropped_fed == 0 ||
        split_head_hits == 0 || split_tail_hits == 0)
      fail("a monitor case never happened");
    if (ROGUE_EN != 0 && got_rogue == 0) fail("no rogue word seen");
    $display("energy words within the drift margin before an extent %0d, after one %0d", lead_words,
             trail_words);
    if (lead_words == 0 || trail_words == 0) fail("no energy word within one side of the margin");
    if (fails == 0) $display("PASS unit_mon");
    else $display("FAIL unit_mon: %0d errors", fails);
    $finish;
  end

endmodule
