// Unit test of pk_tbase against a word-count model of the time base.
`timescale 1ns / 1ps

module tb_tbase;

  localparam longint FRAME_WORDS = 100000;
  localparam longint WATCHDOG = 9_000_000;
  localparam longint SWAP_HOLD = 2048;

  // DUT
  logic        clk = 1'b0;
  logic        rst = 1'b1;
  logic        frame_strobe = 1'b0;
  logic        frame_strobe_lane = 1'b0;
  logic [16:0] cfg_cutoff = 17'd50000;
  logic [16:0] cfg_deadline = 17'd60000;
  logic        snap_req = 1'b0;
  logic [16:0] cutoff_new = 17'd0;
  logic        commit_pass = 1'b0;
  logic        swap_wait = 1'b0;
  wire         swap_wait_next;
  logic        range_busy = 1'b0;
  logic [31:0] tb_frame;
  logic [16:0] tb_fcyc;
  logic [ 1:0] tb_mod3;
  logic [ 2:0] tb_l0_tag;
  logic [16:0] tb_l0_word;
  logic        tb_l1_valid;
  logic [ 2:0] tb_l1_tag;
  logic [16:0] tb_l1_word;
  logic        tb_frame_start;
  logic        tb_sf_start;
  logic        tb_cutoff;
  logic        tb_cutoff_soon;
  logic        tb_cutoff_taken;
  logic        tb_deadline;
  logic        tb_locked;
  logic        tb_slip;
  logic        tb_missing;
  logic [16:0] tb_snap_word;
  logic [16:0] tb_snap_fcyc;

  pk_tbase dut (
      .clk              (clk),
      .rst              (rst),
      .frame_strobe     (frame_strobe),
      .frame_strobe_lane(frame_strobe_lane),
      .cfg_cutoff       (cfg_cutoff),
      .cfg_cutoff_new   (cutoff_new),
      .cfg_swap_wait    (swap_wait),
      .cfg_swap_wait_next(swap_wait_next),
      .range_swap_busy  (range_busy),
      .cfg_deadline     (cfg_deadline),
      .snap_req         (snap_req),
      .tb_frame         (tb_frame),
      .tb_fcyc          (tb_fcyc),
      .tb_mod3          (tb_mod3),
      .tb_l0_tag        (tb_l0_tag),
      .tb_l0_word       (tb_l0_word),
      .tb_l1_valid      (tb_l1_valid),
      .tb_l1_tag        (tb_l1_tag),
      .tb_l1_word       (tb_l1_word),
      .tb_frame_start   (tb_frame_start),
      .tb_sf_start      (tb_sf_start),
      .tb_cutoff        (tb_cutoff),
      .tb_cutoff_soon   (tb_cutoff_soon),
      .tb_cutoff_taken  (tb_cutoff_taken),
      .tb_deadline      (tb_deadline),
      .tb_locked        (tb_locked),
      .tb_slip          (tb_slip),
      .tb_missing       (tb_missing),
      .tb_snap_word     (tb_snap_word),
      .tb_snap_fcyc     (tb_snap_fcyc)
  );

  always #1 clk = ~clk;

  // COMMIT SWAP
  // As in pk_csr: a passed check waits for a superframe start, and the swap
  // cycle loads the new CUTOFF for the next cycle.
  wire         swap_now = swap_wait && tb_sf_start;
  assign       swap_wait_next = commit_pass || (swap_wait && !swap_now);

  always @(posedge clk) begin
    if (rst) swap_wait <= 1'b0;
    else swap_wait <= swap_wait_next;
    if (swap_now) cfg_cutoff <= cutoff_new;
  end

  // MODEL
  // The model keeps the aligned timeline as an origin: word 0 of frame
  // origin_frame lies in cycle origin_cycle with lane origin_lane. Word u
  // of that count (u = 0 at the origin) is in cycle
  // origin_cycle + floor(2 (u + origin_lane) / 3), lane ((u + origin_lane) mod 3 == 1).
  longint origin_cycle;
  longint origin_lane;
  longint origin_frame;
  longint frame_index;  // frames since the origin, for the current cycle
  bit aligned;
  bit good;
  bit locked;
  longint snap_word;
  longint snap_fcyc;
  bit snap_pending;

  // Strobe of the last cycle, judged in this one against the time published
  // in its own cycle
  bit last_strobe;
  bit last_lane;
  bit last_zero;  // last cycle held word 0
  bit last_zero_lane;
  longint last_frame_index;
  longint last_frame;

  int errors = 0;
  int count_slip = 0;
  int count_missing = 0;
  int count_lock = 0;
  int count_snap = 0;
  int count_cutoff = 0;
  int count_deadline = 0;
  int count_early = 0;  // cutoff or deadline of 0 fired in a realign cycle
  bit cutoff_done;  // model took the cutoff of this frame
  bit swap_frame;  // model swapped in this frame
  longint hold_end;  // first cycle after the swap hold
  bit busy_last;  // range_swap_busy of the last cycle
  bit busy_last_falls;  // range_swap_busy fell in the last cycle
  int count_hold_cutoff = 0;  // cutoff at the hold of a swap frame
  int count_hold_later = 0;  // cutoff at the hold, in a frame after the swap frame
  int count_busy_cutoff = 0;  // cutoff in the cycle after range_swap_busy fell
  int count_swap_realign = 0;  // swap frames entered by a realign
  int count_swaps = 0;
  int count_strobe_snap = 0;
  int count_zero_realign[2];  // realign cycles that the old count held word 0 in
  int count_phase[3];

  function automatic longint floor_div(longint a, longint b);
    floor_div = (a >= 0) ? a / b : -((-a + b - 1) / b);
  endfunction

  function automatic longint mod_pos(longint a, longint b);
    mod_pos = a - b * floor_div(a, b);
  endfunction

  function automatic longint start_cycle(longint k);
    start_cycle = origin_cycle + floor_div(2 * (k * FRAME_WORDS + origin_lane), 3);
  endfunction

  function automatic longint start_lane(longint k);
    start_lane = (mod_pos(k * FRAME_WORDS + origin_lane, 3) == 1) ? 1 : 0;
  endfunction

  // Word indices held by cycle c, first one in lane 0
  function automatic void cycle_words(input longint c, output longint first, output bit two);
    longint d;
    d = c - origin_cycle;
    if (mod_pos(d, 2) == 0) begin
      first = 3 * d / 2 - origin_lane;
      two   = 1'b1;
    end else begin
      first = (3 * d + 1) / 2 - origin_lane;
      two   = 1'b0;
    end
  endfunction

  task automatic model_origin(longint c, longint lane, longint frame);
    origin_cycle = c;
    origin_lane  = lane;
    origin_frame = frame;
    frame_index  = 0;
  endtask

  task automatic check(string what, longint got, longint exp, longint c);
    if (got != exp) begin
      errors++;
      if (errors < 20) $display("ERROR cycle %0d: %s is %0d, expected %0d", c, what, got, exp);
    end
  endtask

  // One cycle of the model, with the inputs of that cycle
  task automatic model_cycle(longint c, bit strobe, bit lane);
    bit     in_place;
    bit     realign;
    bit     step;
    bit     exp_slip;
    bit     exp_missing;
    bit     exp_start;
    bit     exp_cutoff;
    bit     exp_deadline;
    longint frame_now;
    longint first;
    bit     two;
    longint fcyc;
    longint w0;
    longint w1;

    // Strobe of the last cycle
    in_place    = last_strobe && aligned && last_zero && (last_zero_lane == last_lane);
    realign     = last_strobe && !in_place;
    exp_slip    = realign && aligned;
    exp_missing = aligned && last_zero && !last_strobe;
    step        = 1'b0;
    if (realign) begin
      if (start_cycle(last_frame_index + 1) == c)
        count_zero_realign[start_lane(last_frame_index+1)]++;
      frame_now = origin_frame + last_frame_index + (last_zero ? 0 : 1);
      step      = (frame_now != last_frame);
      model_origin(c - 1, last_lane, frame_now);
      count_phase[last_lane?1 : 0]++;
    end

    // Published time of this cycle
    while (start_cycle(frame_index + 1) <= c) frame_index++;
    cycle_words(c, first, two);
    fcyc         = c - start_cycle(frame_index);
    frame_now    = origin_frame + frame_index;
    w0           = mod_pos(first, FRAME_WORDS);
    w1           = mod_pos(first + 1, FRAME_WORDS);
    exp_start    = (fcyc == 0) || step;
    if (exp_start) cutoff_done = 1'b0;
    if (exp_start) swap_frame = swap_wait && mod_pos(frame_now, 8) == 0;
    if (exp_start && swap_frame) begin
      count_swaps++;
      count_swap_realign += step;
      hold_end = c - fcyc + SWAP_HOLD;
    end
    exp_cutoff = !cutoff_done && fcyc >= cfg_cutoff && c >= hold_end && !busy_last;
    if (exp_cutoff) cutoff_done = 1'b1;
    exp_deadline = (fcyc == cfg_deadline) || (step && cfg_deadline == 0);
    check("tb_frame", tb_frame, frame_now, c);
    check("tb_mod3", tb_mod3, mod_pos(frame_now, 3), c);
    check("tb_fcyc", tb_fcyc, fcyc, c);
    check("tb_l0_word", tb_l0_word, w0, c);
    check("tb_l0_tag", tb_l0_tag, mod_pos(origin_frame + floor_div(first, FRAME_WORDS), 8), c);
    check("tb_l1_valid", tb_l1_valid, two, c);
    if (two) begin
      check("tb_l1_word", tb_l1_word, w1, c);
      check("tb_l1_tag", tb_l1_tag, mod_pos(origin_frame + floor_div(first + 1, FRAME_WORDS), 8),
            c);
    end
    check("tb_frame_start", tb_frame_start, exp_start, c);
    check("tb_sf_start", tb_sf_start, exp_start && mod_pos(frame_now, 8) == 0, c);
    check("tb_cutoff", tb_cutoff, exp_cutoff, c);
    check("tb_cutoff_soon", tb_cutoff_soon, exp_cutoff, c);
    check("tb_cutoff_taken", tb_cutoff_taken, cutoff_done && !exp_cutoff, c);
    check("tb_deadline", tb_deadline, exp_deadline, c);
    check("tb_slip", tb_slip, exp_slip, c);
    check("tb_missing", tb_missing, exp_missing, c);
    check("tb_locked", tb_locked, locked, c);
    if (snap_pending) begin
      check("tb_snap_word", tb_snap_word, snap_word, c);
      check("tb_snap_fcyc", tb_snap_fcyc, snap_fcyc, c);
    end
    if (fcyc == 0) count_phase[2] += (two == 0);
    if (tb_cutoff) count_cutoff++;
    if (tb_cutoff && swap_frame && fcyc == SWAP_HOLD) count_hold_cutoff++;
    if (tb_cutoff && !swap_frame && c == hold_end) count_hold_later++;
    if (tb_cutoff && c > hold_end && busy_last_falls && fcyc > cfg_cutoff && !exp_start)
      count_busy_cutoff++;
    if (tb_deadline) count_deadline++;
    if (realign && fcyc != 0 && (tb_cutoff || tb_deadline) && (cfg_cutoff == 0 || cfg_deadline == 0))
      count_early++;
    count_slip += exp_slip;
    count_missing += exp_missing;

    // State for the next cycle
    if (snap_req) begin
      snap_word    = w0;
      snap_fcyc    = fcyc;
      snap_pending = 1'b1;
      count_snap++;
      count_strobe_snap += strobe;
    end
    if (realign) begin
      aligned = 1'b1;
      good    = 1'b0;
      locked  = 1'b0;
    end else if (in_place) begin
      if (good && !locked) count_lock++;
      if (good) locked = 1'b1;
      good = 1'b1;
    end
    last_strobe      = strobe;
    last_lane        = lane;
    last_zero        = (fcyc == 0);
    last_zero_lane   = two && (w0 != 0);
    last_frame_index = frame_index;
    last_frame       = frame_now;
    busy_last_falls  = busy_last && !range_busy;
    busy_last        = range_busy;
  endtask

  task automatic model_reset();
    model_origin(0, 0, 0);
    aligned          = 1'b0;
    good             = 1'b0;
    locked           = 1'b0;
    snap_pending     = 1'b0;
    last_strobe      = 1'b0;
    last_lane        = 1'b0;
    last_zero        = 1'b0;
    last_zero_lane   = 1'b0;
    last_frame_index = 0;
    last_frame       = 0;
    cutoff_done      = 1'b0;
    swap_frame       = 1'b0;
    hold_end         = -1;
    busy_last        = 1'b0;
    busy_last_falls  = 1'b0;
  endtask

  // STIMULUS
  // External words: word W of the receiver count is in cycle
  // WORD_BASE_CYCLE + floor(2 W / 3) with lane (W mod 3 == 1).
  localparam longint WORD_BASE_CYCLE = 500;

  // range_swap_busy is high in cycles [busy_from, busy_to) of the segment
  longint busy_from     [$];
  longint busy_to       [$];

  function automatic bit busy_at(longint c);
    busy_at = 1'b0;
    foreach (busy_from[i]) if (c >= busy_from[i] && c < busy_to[i]) busy_at = 1'b1;
  endfunction
  longint strobe_cycle_q[$];
  bit     strobe_lane_q [$];

  task automatic plan_strobe(longint w);
    strobe_cycle_q.push_back(WORD_BASE_CYCLE + floor_div(2 * w, 3));
    strobe_lane_q.push_back(mod_pos(w, 3) == 1);
  endtask

  // A phase run of frames from word w, every frame in place unless skipped
  task automatic plan_run(inout longint w, input int frames, input int skip);
    for (int k = 0; k < frames; k++) begin
      if (k != skip) plan_strobe(w);
      w += FRAME_WORDS;
    end
  endtask

  longint cycle;
  longint segment_start;
  int     seed;

  task automatic run_until(longint stop);
    bit strobe;
    bit lane;
    while (cycle < stop) begin
      @(negedge clk);
      strobe = 1'b0;
      lane   = 1'b0;
      if (strobe_cycle_q.size() != 0 && strobe_cycle_q[0] == cycle - segment_start) begin
        strobe = 1'b1;
        lane   = strobe_lane_q[0];
        void'(strobe_cycle_q.pop_front());
        void'(strobe_lane_q.pop_front());
      end
      frame_strobe      = strobe;
      range_busy        = busy_at(cycle - segment_start);
      frame_strobe_lane = strobe ? lane : 1'($urandom_range(0, 1));
      // Snapshots are taken often around strobes, where the published time
      // switches from the flywheel to the realigned count.
      if (strobe || last_strobe) snap_req = 1'($urandom_range(0, 1));
      else snap_req = ($urandom_range(0, 3999) == 0);
      rst = 1'b0;
      #0.1;
      model_cycle(cycle - segment_start, strobe, lane);
      cycle++;
      if (cycle > WATCHDOG) begin
        $display("FAIL unit_tbase: watchdog at cycle %0d", cycle);
        $finish;
      end
    end
  endtask

  task automatic do_reset();
    @(negedge clk);
    rst          = 1'b1;
    frame_strobe = 1'b0;
    range_busy = 1'b0;
    busy_from.delete();
    busy_to.delete();
    repeat (4) @(negedge clk);
    // the next negedge drives rst low and starts cycle 0
    segment_start = cycle;
    model_reset();
  endtask

  initial begin
    longint w;
    longint shift;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cfg_cutoff         = 17'($urandom_range(1000, 60000));
    cfg_deadline       = 17'($urandom_range(int'(cfg_cutoff) + 1, 66666));
    cycle              = 0;
    count_phase        = '{0, 0, 0};
    count_zero_realign = '{0, 0};

    // SEGMENT 1
    // Free run for a frame and a half, align on a phase B strobe, walk
    // through B, C and A in place and lose one strobe. Then slip to a far
    // word with a lane change, onto a phase C strobe, two cycles late in
    // lane 1 and one word late into a two-word cycle.
    w                  = 150000 + $urandom_range(0, 30000);
    while (mod_pos(w, 3) != 1) w++;
    plan_run(w, 7, 5);
    shift = $urandom_range(10000, 60000);
    if (mod_pos(w + shift, 3) == 1) shift++;
    w += shift;
    plan_run(w, 4, -1);
    w += $urandom_range(1, 3000);
    while (mod_pos(w, 3) != 2) w++;
    plan_run(w, 5, -1);
    // two cycles late in lane 1, then one word late from phase C to phase A
    w += 3;
    plan_run(w, 4, -1);
    w += 1;
    plan_run(w, 4, -1);
    do_reset();
    run_until(segment_start + WORD_BASE_CYCLE + floor_div(2 * w, 3) + 1000);

    // SEGMENT 2
    // After a reset in mid-frame, the first strobe lands exactly on the
    // free-running word 0 of frame 2, so the frame number steps only once.
    // reset first, as pk_csr changes CUTOFF only at a swap
    rst          = 1'b1;
    cfg_cutoff   = 17'd1;
    cfg_deadline = 17'd66666;
    w            = 2 * FRAME_WORDS - 3 * WORD_BASE_CYCLE / 2;
    plan_run(w, 4, -1);
    do_reset();
    run_until(segment_start + WORD_BASE_CYCLE + floor_div(2 * w, 3) + 1000);

    // SEGMENT 3
    // With CUTOFF and DEADLINE at 0, align in mid-frame, realign again in
    // the very next cycle, run in place and slip to another mid-frame word.
    // The realigned frames have no cycle 0. Then, in each phase, a strobe
    // comes one cycle ahead of word 0, so that the realign lands on the old
    // word 0, and three strobes in place follow.
    // reset first, as pk_csr changes CUTOFF only at a swap
    rst          = 1'b1;
    cfg_cutoff   = 17'd0;
    cfg_deadline = 17'd0;
    w            = 50000 + $urandom_range(0, 30000);
    while (mod_pos(w, 3) != 0) w++;
    plan_strobe(w);
    w += 2;
    plan_run(w, 4, -1);
    w += $urandom_range(20000, 40000);
    plan_run(w, 3, -1);
    for (int k = 0; k < 3; k++) begin
      shift = w - 1;
      while (floor_div(2 * shift, 3) != floor_div(2 * w, 3) - 1) shift--;
      plan_strobe(shift);
      w += FRAME_WORDS;
      plan_run(w, 3, -1);
    end
    do_reset();
    run_until(segment_start + WORD_BASE_CYCLE + floor_div(2 * w, 3) + 1000);

    // SEGMENT 4
    // Commit swaps of CUTOFF from 50,000 to 0, to 1,000 and back to 50,000.
    // The first two swap frames take their cutoff at the hold, and the frame
    // before the second swap in its cycle 0.
    // reset first, as pk_csr changes CUTOFF only at a swap
    rst          = 1'b1;
    cfg_cutoff   = 17'd50000;
    cfg_deadline = 17'd60000;
    do_reset();
    // range_swap_busy rises two cycles after each swap and falls within the hold
    for (int k = 1; k <= 3; k++) begin
      busy_from.push_back(start_cycle(8 * k) + 2);
      busy_to.push_back(start_cycle(8 * k) + 3 + $urandom_range(0, 1500));
    end
    cutoff_new = 17'd0;
    commit_pass = 1'b1;
    run_until(cycle + 2);
    commit_pass = 1'b0;
    run_until(segment_start + start_cycle(9) + 100);
    cutoff_new = 17'd1000;
    commit_pass = 1'b1;
    run_until(cycle + 2);
    commit_pass = 1'b0;
    run_until(segment_start + start_cycle(17) + 100);
    cutoff_new = 17'd50000;
    commit_pass = 1'b1;
    run_until(cycle + 2);
    commit_pass = 1'b0;
    run_until(segment_start + start_cycle(26));

    // SEGMENT 5
    // Twenty strobes in lane 1, 3 to 20,000 words apart, so the first aligns
    // and every later one slips. Short distances land a strobe in the first
    // cycles of the new time.
    rst = 1'b1;
    w   = $urandom_range(1000, 30000);
    for (int k = 0; k < 20; k++) begin
      while (mod_pos(w, 3) != 1) w++;
      plan_strobe(w);
      w += ($urandom_range(0, 3) == 0) ? $urandom_range(2, 6) : $urandom_range(2, 20000);
    end
    do_reset();
    run_until(segment_start + WORD_BASE_CYCLE + floor_div(2 * w, 3) + 1000);

    // SEGMENT 6
    // A commit to CUTOFF 1 swaps at frame 8, and about 200 cycles later a
    // strobe enters frame 9 by a realign: the hold goes on into frame 9 and
    // its cutoff comes 2,048 cycles after the swap. The next swap, at frame
    // 16, meets a realign as well, and range_swap_busy stays high until 2,600
    // cycles after the swap, past the hold, so the cutoff of frame 17 waits
    // for it. A strobe 2,000 cycles ahead of frame 24 then enters the swap
    // frame by a realign, and at frame 32 a realign comes after the hold
    // while range_swap_busy is still high.
    rst = 1'b1;
    cfg_cutoff = 17'd50000;
    cfg_deadline = 17'd60000;
    w = 8 * FRAME_WORDS + 300 - 3 * WORD_BASE_CYCLE / 2;
    while (mod_pos(w, 3) != 0) w++;
    plan_strobe(w);
    w += 7 * FRAME_WORDS + 300;
    plan_strobe(w);
    do_reset();
    busy_from.push_back(start_cycle(8) + 2);
    busy_to.push_back(start_cycle(8) + 100);
    cutoff_new = 17'd1;
    commit_pass = 1'b1;
    run_until(cycle + 2);
    commit_pass = 1'b0;
    run_until(segment_start + start_cycle(9) - 1000);
    if (tb_frame != 9) begin
      errors++;
      $display("ERROR: frame %0d after the realign of segment 6, expected 9", tb_frame);
    end
    // frame 16 starts 7 frames after the realign of frame 9
    busy_from.push_back(WORD_BASE_CYCLE + floor_div(2 * (w - 300), 3) + 2);
    busy_to.push_back(WORD_BASE_CYCLE + floor_div(2 * (w - 300), 3) + 2600);
    commit_pass = 1'b1;
    run_until(cycle + 2);
    commit_pass = 1'b0;
    run_until(segment_start + WORD_BASE_CYCLE + floor_div(2 * w, 3) + 4000);
    w += 7 * FRAME_WORDS - 3000;
    while (mod_pos(w, 3) != 0) w++;
    plan_strobe(w);
    busy_from.push_back(WORD_BASE_CYCLE + floor_div(2 * w, 3) + 3);
    busy_to.push_back(WORD_BASE_CYCLE + floor_div(2 * w, 3) + 1000);
    commit_pass = 1'b1;
    run_until(cycle + 2);
    commit_pass = 1'b0;
    run_until(segment_start + WORD_BASE_CYCLE + floor_div(2 * w, 3) + 4000);
    w += 8 * FRAME_WORDS;
    busy_from.push_back(WORD_BASE_CYCLE + floor_div(2 * w, 3) + 2);
    busy_to.push_back(WORD_BASE_CYCLE + floor_div(2 * w, 3) + 2600);
    w += 3450;
    plan_strobe(w);
    commit_pass = 1'b1;
    run_until(cycle + 2);
    commit_pass = 1'b0;
    run_until(segment_start + WORD_BASE_CYCLE + floor_div(2 * w, 3) + 4000);

    // RESULT
    $display("slips %0d, missing %0d, locks %0d, snapshots %0d, cutoffs %0d, deadlines %0d",
             count_slip, count_missing, count_lock, count_snap, count_cutoff, count_deadline);
    $display("alignments in lane 0 %0d, lane 1 %0d, one-word starts %0d", count_phase[0],
             count_phase[1], count_phase[2]);
    $display("pulses of a zero setting after a realign %0d, snapshots in strobe cycles %0d",
             count_early, count_strobe_snap);
    $display("realigns onto the old word 0 in lane 0 %0d, lane 1 %0d", count_zero_realign[0],
             count_zero_realign[1]);
    $display("swaps %0d, cutoffs at the swap hold %0d, at the hold after a realign %0d",
             count_swaps, count_hold_cutoff, count_hold_later);
    $display("cutoffs that waited past the hold for range_swap_busy %0d, swap frames entered by a realign %0d",
             count_busy_cutoff, count_swap_realign);
    if (count_slip < 4 || count_missing < 2 || count_lock < 4 || count_snap < 10 ||
        count_phase[0] < 2 || count_phase[1] < 22 || count_phase[2] < 2 ||
        count_cutoff < 20 || count_deadline < 20 || count_early < 2 || count_strobe_snap < 5 ||
        count_zero_realign[0] < 1 || count_zero_realign[1] < 1 ||
        count_swaps < 7 || count_hold_cutoff < 3 || count_hold_later < 1 ||
        count_busy_cutoff < 2 || count_swap_realign < 1)
      $display("FAIL unit_tbase: scenario did not reach every case");
    else if (errors != 0) $display("FAIL unit_tbase: %0d mismatches", errors);
    else $display("PASS unit_tbase");
    $finish;
  end

endmodule
