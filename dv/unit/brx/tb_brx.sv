// Unit test of pk_brx with pk_tbase and a model of the frame ring.
`timescale 1ns / 1ps

module tb_brx;

  localparam longint FRAME_WORDS = 100000;
  localparam longint WATCHDOG = 1_300_000;
  localparam int KINDS = 3;
  localparam int MAX_BURSTS = 512;

  // Frames of the scenario, numbered as the time base numbers them
  localparam int FIRST_FRAME = 1;
  localparam int DEAD_FRAME = 4;
  localparam int EMPTY_FRAME = 6;
  localparam int LATE_FRAME = 7;
  localparam int SLIP_FRAME = 8;
  localparam int LAST_FRAME = 13;

  // Words of every frame left free of bursts, for the slip and the late delivery
  localparam longint GAP_START = 38000;
  localparam longint GAP_END = 44000;
  localparam longint GAP_MID = 41000;

  // DUT
  logic        clk = 1'b0;
  logic        rst = 1'b1;
  logic        frame_strobe = 1'b0;
  logic        frame_strobe_lane = 1'b0;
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
  logic        tb_deadline;
  logic        tb_locked;
  logic        tb_slip;
  logic        tb_realign;
  logic        tb_realign_lane;
  logic [ 2:0] tb_align_tag;
  logic        tb_realign_soon;
  logic        tb_realign_lane_soon;
  logic [ 2:0] tb_align_tag_soon;
  logic        tb_slip_soon;
  logic        tb_fly_two;
  logic [ 2:0] tb_fly_last_tag;
  logic [16:0] tb_fly_last_word;
  logic        tb_missing;
  logic [16:0] tb_snap_word;
  logic [16:0] tb_snap_fcyc;

  logic [ 7:0] slot_state;
  logic [11:0] slot_tag;
  logic [39:0] slot_bursts;
  logic        ring_rd_en;
  logic [ 1:0] ring_rd_slot;
  logic [ 8:0] ring_rd_index;
  logic [63:0] ring_rd_data;
  logic        brx_reset;
  logic        brx_reset_lane;
  logic [ 1:0] brx_profile;
  logic        brx_lock_open;
  logic        brx_lock_open_lane;
  logic        brx_lock_close;
  logic        brx_lock_close_lane;
  logic        ev_late;

  pk_tbase u_tbase (
      .clk              (clk),
      .rst              (rst),
      .frame_strobe     (frame_strobe),
      .frame_strobe_lane(frame_strobe_lane),
      .cfg_cutoff       (17'd50000),
      .cfg_cutoff_new   (17'd50000),
      .cfg_swap_wait    (1'b0),
      .cfg_swap_wait_next(1'b0),
      .range_swap_busy  (1'b0),
      .cfg_deadline     (17'd60000),
      .snap_req         (1'b0),
      .tb_frame         (tb_frame),
      .tb_fcyc          (tb_fcyc),
      .tb_mod3          (tb_mod3),
      .tb_l0_tag        (tb_l0_tag),
      .tb_l0_word       (tb_l0_word),
      .tb_l1_valid      (tb_l1_valid),
      .tb_l1_tag        (tb_l1_tag),
      .tb_l1_word       (tb_l1_word),
      .tb_realign       (tb_realign),
      .tb_realign_lane  (tb_realign_lane),
      .tb_align_tag     (tb_align_tag),
      .tb_realign_soon  (tb_realign_soon),
      .tb_realign_lane_soon(tb_realign_lane_soon),
      .tb_align_tag_soon(tb_align_tag_soon),
      .tb_slip_soon     (tb_slip_soon),
      .tb_fly_two       (tb_fly_two),
      .tb_fly_last_tag  (tb_fly_last_tag),
      .tb_fly_last_word (tb_fly_last_word),
      .tb_frame_start   (tb_frame_start),
      .tb_sf_start      (tb_sf_start),
      .tb_cutoff        (tb_cutoff),
      .tb_cutoff_soon   (),
      .tb_cutoff_taken  (),
      .tb_deadline      (tb_deadline),
      .tb_locked        (tb_locked),
      .tb_slip          (tb_slip),
      .tb_missing       (tb_missing),
      .tb_snap_word     (tb_snap_word),
      .tb_snap_fcyc     (tb_snap_fcyc)
  );

  pk_brx dut (
      .clk                (clk),
      .rst                (rst),
      .tb_l0_tag          (tb_l0_tag),
      .tb_l0_word         (tb_l0_word),
      .tb_l1_valid        (tb_l1_valid),
      .tb_l1_tag          (tb_l1_tag),
      .tb_l1_word         (tb_l1_word),
      .tb_frame           (tb_frame),
      .tb_slip            (tb_slip),
      .tb_realign         (tb_realign),
      .tb_realign_lane    (tb_realign_lane),
      .tb_align_tag       (tb_align_tag),
      .tb_realign_soon    (tb_realign_soon),
      .tb_realign_lane_soon(tb_realign_lane_soon),
      .tb_align_tag_soon  (tb_align_tag_soon),
      .tb_slip_soon       (tb_slip_soon),
      .tb_fly_two         (tb_fly_two),
      .tb_fly_last_tag    (tb_fly_last_tag),
      .tb_fly_last_word   (tb_fly_last_word),
      .slot_state         (slot_state),
      .slot_tag           (slot_tag),
      .slot_bursts        (slot_bursts),
      .ring_rd_en         (ring_rd_en),
      .ring_rd_slot       (ring_rd_slot),
      .ring_rd_index      (ring_rd_index),
      .ring_rd_data       (ring_rd_data),
      .brx_reset          (brx_reset),
      .brx_reset_lane     (brx_reset_lane),
      .brx_profile        (brx_profile),
      .brx_lock_open      (brx_lock_open),
      .brx_lock_open_lane (brx_lock_open_lane),
      .brx_lock_close     (brx_lock_close),
      .brx_lock_close_lane(brx_lock_close_lane),
      .ev_late            (ev_late)
  );

  always #1 clk = ~clk;

  function automatic longint floor_div(longint a, longint b);
    floor_div = (a >= 0) ? a / b : -((-a + b - 1) / b);
  endfunction

  function automatic longint mod_pos(longint a, longint b);
    mod_pos = a - b * floor_div(a, b);
  endfunction

  // RING MODEL
  logic [ 1:0] ring_state   [4];
  logic [ 2:0] ring_tag     [4];
  logic [ 9:0] ring_count   [4];
  logic [63:0] ring_desc    [4] [MAX_BURSTS];
  logic        read_valid_q;
  logic [63:0] read_data_q;

  always_comb begin
    for (int s = 0; s < 4; s++) begin
      slot_state[2*s+:2]    = ring_state[s];
      slot_tag[3*s+:3]      = ring_tag[s];
      slot_bursts[10*s+:10] = ring_count[s];
    end
  end

  int errors = 0;

  // Read data is random unless a read was issued two cycles before. A read
  // granted in the slip pulse is issued in the next cycle, when pk_map has
  // already marked its slot dead, so a dead slot is accepted there. pk_brx
  // flushes that read.
  logic slip_q;

  always @(posedge clk) begin
    read_valid_q <= ring_rd_en;
    read_data_q  <= ring_desc[ring_rd_slot][ring_rd_index];
    ring_rd_data <= read_valid_q ? read_data_q : {$urandom, $urandom};
    slip_q       <= tb_slip;
    if (!rst && ring_rd_en &&
        (!(ring_state[ring_rd_slot] == 2'd2 || (slip_q && ring_state[ring_rd_slot] == 2'd3)) ||
         {1'b0, ring_rd_index} >= ring_count[ring_rd_slot])) begin
      errors++;
      $display("ERROR: ring read of slot %0d index %0d, state %0d, count %0d", ring_rd_slot,
               ring_rd_index, ring_state[ring_rd_slot], ring_count[ring_rd_slot]);
    end
  end

  // PROFILES
  int guard[4];
  int preamble[4];
  int delim[4];
  int lead[KINDS][4];  // reset lead, open lead, close lag (negative lead)

  task automatic make_profiles();
    int dmin;
    int gpmin;
    int margin;
    int base;
    dmin  = 99;
    gpmin = 99;
    for (int p = 0; p < 4; p++) begin
      guard[p]    = $urandom_range(1, 4);
      preamble[p] = $urandom_range(1, 8);
      delim[p]    = $urandom_range(2, 4);
      if (delim[p] < dmin) dmin = delim[p];
      if (guard[p] + preamble[p] < gpmin) gpmin = guard[p] + preamble[p];
    end
    // Leads of one kind differ by at most M - 1 between profiles
    margin = dmin + gpmin - 1;
    base   = $urandom_range(180, 255 - margin);
    for (int p = 0; p < 4; p++) lead[0][p] = base + $urandom_range(0, margin);
    base = $urandom_range(1, 60);
    for (int p = 0; p < 4; p++) lead[1][p] = base + $urandom_range(0, margin);
    base = $urandom_range(10, 255 - margin);
    for (int p = 0; p < 4; p++) lead[2][p] = -(base + $urandom_range(0, margin));
  endtask

  // FRAMES
  // Word 0 of frame f is word frame_word[f] of the receiver count, and word
  // W of that count is in cycle WORD_CYCLE0 + floor(2 W / 3), lane (W mod 3 == 1).
  longint WORD_CYCLE0;
  longint frame_word[LAST_FRAME + 2];
  longint plan_word[LAST_FRAME + 1];  // word 0 of the frame in the timeline it was planned in
  longint plan_cycle[LAST_FRAME + 1];
  longint deliver_cycle[LAST_FRAME + 1];
  bit frame_planned[LAST_FRAME + 1];
  int burst_count[LAST_FRAME + 1];
  longint burst_offset[LAST_FRAME + 1][MAX_BURSTS][KINDS];
  int burst_profile[LAST_FRAME + 1][MAX_BURSTS];
  longint slip_cycle;
  longint dead_cycle;  // the ring marks pre-slip frames dead here
  longint slip_word;
  longint end_cycle;

  function automatic longint word_cycle(longint w);
    word_cycle = WORD_CYCLE0 + floor_div(2 * w, 3);
  endfunction

  function automatic bit word_lane(longint w);
    word_lane = (mod_pos(w, 3) == 1);
  endfunction

  // Bursts in time order: dense at both ends (so leads cross into the
  // previous frame and close lags into the next), sparse in between, and
  // nothing in the gap. The first burst puts a reset or open strobe on one
  // of words -2 to 1, and the last burst ends on word 99,999 with its close
  // strobe on one of words 99,998 to 100,001.
  // Word near word 0 of a frame that is in lane 1 and needs the lane-1
  // compare across the frame boundary: word 1 in phase A, 0 in B, -1 in C
  function automatic longint edge_word(longint zero_word);
    case (mod_pos(
        zero_word, 3
    ))
      0: edge_word = 1;
      1: edge_word = 0;
      default: edge_word = -1;
    endcase
  endfunction

  task automatic make_bursts(int f);
    longint start;
    longint length;
    longint limit;
    longint d;
    int     n;
    int     p;
    int     overhead;
    int     kind;
    int     last_p;
    longint head;
    longint tail;
    n = 0;
    if (f == EMPTY_FRAME) begin
      burst_count[f] = 0;
      return;
    end
    p      = $urandom_range(0, 3);
    kind   = $urandom_range(0, 1);
    last_p = $urandom_range(0, 3);
    head   = int'($urandom_range(0, 3)) - 2;
    tail   = int'($urandom_range(0, 3)) + FRAME_WORDS - 2;
    // Mostly the word that sits in lane 1 of a two-word cycle after a
    // one-word cycle, where the fire compare wraps two words back
    if ($urandom_range(0, 3) != 0) begin
      head = edge_word(plan_word[f]);
      tail = FRAME_WORDS + edge_word(plan_word[f] + FRAME_WORDS);
    end
    start = head + lead[kind][p] - guard[p] - preamble[p];
    if (start < 0) start = 0;
    limit = tail + lead[2][last_p] - guard[last_p] - preamble[last_p];
    while (n < MAX_BURSTS - 1) begin
      overhead = guard[p] + preamble[p] + delim[p];
      if (start < 1500 || start >= 98500) length = overhead + 1;
      else length = overhead + $urandom_range(1, 3000);
      if (start + length > GAP_START && start < GAP_END) begin
        start = GAP_END + $urandom_range(0, 50);
        continue;
      end
      if (start + length > limit) length = limit - start;
      if (length < overhead + 1) break;
      // the last burst before the dense tail stops short of it
      if (start < 98500 && start + length > 98500) length = 98500 - start;
      if (length < overhead + 1) begin
        start = 98500;
        continue;
      end
      d = start + guard[p] + preamble[p];
      for (int k = 0; k < KINDS; k++) burst_offset[f][n][k] = d - lead[k][p];
      burst_profile[f][n] = p;
      n++;
      start += length;
      if (start >= 1500 && start < 98500 && $urandom_range(0, 3) == 0)
        start += $urandom_range(1, 4000);
      p = $urandom_range(0, 3);
    end
    d = limit + guard[last_p] + preamble[last_p];
    for (int k = 0; k < KINDS; k++) burst_offset[f][n][k] = d - lead[k][last_p];
    burst_profile[f][n] = last_p;
    burst_count[f] = n + 1;
  endtask

  // EXPECTED STROBES
  // One entry per kind and cycle: lane, profile and whether it has fired
  typedef struct {
    bit lane;
    int profile;
    int frame;
    bit fired;
  } strobe_t;

  strobe_t expect_q            [KINDS]                                              [longint];
  int      expected_total = 0;
  int      expected_late = 0;
  int      count_fired         [KINDS];
  int      count_before = 0;
  int      count_after = 0;
  int      count_late = 0;
  int      count_discarded = 0;
  int      count_edge          [    4];  // strobes on words 99,998, 99,999, 0 and 1

  task automatic expect_frame(int f, longint now);
    longint w;
    longint c;
    for (int b = 0; b < burst_count[f]; b++) begin
      for (int k = 0; k < KINDS; k++) begin
        w = plan_word[f] + burst_offset[f][b][k];
        c = word_cycle(w);
        if (c < now + 2) begin
          expected_late++;
          continue;
        end
        if (c < now + 1000) begin
          errors++;
          $display("ERROR: scenario puts a strobe %0d cycles after a late delivery", c - now);
        end
        if (expect_q[k].exists(c)) begin
          errors++;
          $display("ERROR: scenario has two strobes of kind %0d in cycle %0d", k, c);
        end
        expect_q[k][c] = '{word_lane(w), (k == 0) ? burst_profile[f][b] : 0, f, 1'b0};
        expected_total++;
        if (mod_pos(burst_offset[f][b][k] + 2, FRAME_WORDS) < 4)
          count_edge[mod_pos(burst_offset[f][b][k]+2, FRAME_WORDS)]++;
        if (burst_offset[f][b][k] < 0) count_before++;
        if (burst_offset[f][b][k] >= FRAME_WORDS) count_after++;
      end
    end
  endtask

  // Strobes of frames discarded by the slip, due after it, never fire
  task automatic discard_after_slip(bit allow_near);
    longint c;
    longint drop[$];
    for (int k = 0; k < KINDS; k++) begin
      drop.delete();
      if (expect_q[k].first(c)) begin
        do begin
          if (!allow_near && c >= slip_cycle - 2 && c <= slip_cycle + 2) begin
            errors++;
            $display("ERROR: scenario puts a strobe next to the slip");
          end
          if (c > slip_cycle && expect_q[k][c].frame <= SLIP_FRAME + 1) drop.push_back(c);
        end while (expect_q[k].next(
            c
        ));
      end
      foreach (drop[i]) expect_q[k].delete(drop[i]);
      expected_total -= drop.size();
      count_discarded += drop.size();
    end
  endtask

  task automatic check_kind(int k, longint c, bit fire, bit lane, int profile);
    if (expect_q[k].exists(c)) begin
      if (!fire) begin
        errors++;
        if (errors < 20) $display("ERROR cycle %0d: strobe kind %0d did not fire", c, k);
      end else if (lane != expect_q[k][c].lane || profile != expect_q[k][c].profile) begin
        errors++;
        if (errors < 20)
          $display(
              "ERROR cycle %0d: strobe kind %0d lane %0d profile %0d, expected %0d %0d",
              c,
              k,
              lane,
              profile,
              expect_q[k][c].lane,
              expect_q[k][c].profile
          );
      end else begin
        expect_q[k][c].fired = 1'b1;
        count_fired[k]++;
      end
    end else if (fire) begin
      errors++;
      if (errors < 20) $display("ERROR cycle %0d: strobe kind %0d fired unexpectedly", c, k);
    end
  endtask

  task automatic check_outputs(longint c);
    check_kind(0, c, brx_reset, brx_reset_lane, brx_profile);
    check_kind(1, c, brx_lock_open, brx_lock_open_lane, 0);
    check_kind(2, c, brx_lock_close, brx_lock_close_lane, 0);
    if (!brx_reset && brx_profile != 2'd0) begin
      errors++;
      $display("ERROR cycle %0d: brx_profile %0d without brx_reset", c, brx_profile);
    end
  endtask

  // Descriptors of frame f into its slot
  task automatic write_frame(int f);
    ring_count[f%4] = 10'(burst_count[f]);
    for (int b = 0; b < burst_count[f]; b++)
    ring_desc[f%4][b] = {
      8'($urandom_range(0, 255)),
      2'(burst_profile[f][b]),
      18'(burst_offset[f][b][2]),
      18'(burst_offset[f][b][1]),
      18'(burst_offset[f][b][0])
    };
  endtask

  // SCENARIO
  int seed;

  task automatic build_scenario();
    bit     lane_b;
    longint shift;
    lane_b                  = $urandom_range(0, 1);
    // Frame 1 starts at cycle 1000 of the free-running frame 0
    WORD_CYCLE0             = 1000 - 2000;
    frame_word[FIRST_FRAME] = 3000 + lane_b;
    for (int f = FIRST_FRAME + 1; f <= SLIP_FRAME; f++)
      frame_word[f] = frame_word[f-1] + FRAME_WORDS;
    // The slip strobe comes early, in the gap of the slip frame, in a
    // two-word cycle so that the new alignment holds.
    slip_word = frame_word[SLIP_FRAME] + GAP_MID + $urandom_range(0, 30);
    while (mod_pos(slip_word, 3) == 2) slip_word++;
    slip_cycle = word_cycle(slip_word);
    dead_cycle = slip_cycle + $urandom_range(1, 4);
    frame_word[SLIP_FRAME+1] = slip_word;
    for (int f = SLIP_FRAME + 2; f <= LAST_FRAME + 1; f++)
      frame_word[f] = frame_word[f-1] + FRAME_WORDS;
    for (int f = 0; f <= LAST_FRAME; f++)
      plan_word[f] = (f <= SLIP_FRAME + 1) ?
          frame_word[FIRST_FRAME] + (f - FIRST_FRAME) * FRAME_WORDS : frame_word[f];
    end_cycle = word_cycle(frame_word[LAST_FRAME+1]) + 2000;

    // Frame f is planned at the cutoff of frame f - 2 and delivered a little
    // later. Frames whose run would fall after the slip in the old timeline
    // are never planned.
    for (int f = 0; f <= LAST_FRAME; f++) begin
      frame_planned[f] = (f >= FIRST_FRAME + 2) && (f != SLIP_FRAME + 2);
      plan_cycle[f] = frame_planned[f] ? word_cycle(frame_word[f-2]) + 50000 : -1;
      deliver_cycle[f] = plan_cycle[f] + $urandom_range(100, 5000);
      if (f == LATE_FRAME) deliver_cycle[f] = word_cycle(frame_word[f] + GAP_MID);
      if (frame_planned[f]) make_bursts(f);
    end
  endtask

  // Ring actions of one cycle, seen by the design in that cycle
  task automatic ring_cycle(longint c);
    for (int f = 0; f <= LAST_FRAME; f++) begin
      if (!frame_planned[f]) continue;
      if (c == plan_cycle[f]) begin
        if (ring_state[f%4] != 2'd0) begin
          errors++;
          $display("ERROR: scenario plans frame %0d into a busy slot", f);
        end
        ring_state[f%4] = 2'd1;
        ring_tag[f%4]   = 3'(f);
        write_frame(f);
      end
      if (c == deliver_cycle[f] && ring_state[f%4] == 2'd1 && ring_tag[f%4] == 3'(f)) begin
        if (f == DEAD_FRAME) ring_state[f%4] = 2'd3;
        else begin
          ring_state[f%4] = 2'd2;
          expect_frame(f, c);
        end
      end
    end
    // A slot is freed when the frame two after its own begins
    for (int f = FIRST_FRAME + 2; f <= LAST_FRAME + 1; f++) begin
      if (c == word_cycle(frame_word[f]) && ring_tag[(f-2)%4] == 3'(f - 2))
        ring_state[(f-2)%4] = 2'd0;
    end
    // The ring marks every planned frame dead soon after a slip
    if (c == dead_cycle)
      for (int s = 0; s < 4; s++)
        if (ring_state[s] == 2'd1 || ring_state[s] == 2'd2) ring_state[s] = 2'd3;
  endtask

  function automatic bit strobe_at(longint c, output bit lane);
    lane = 1'b0;
    strobe_at = 1'b0;
    for (int f = FIRST_FRAME; f <= LAST_FRAME + 1; f++) begin
      if (word_cycle(frame_word[f]) == c) begin
        strobe_at = 1'b1;
        lane = word_lane(frame_word[f]);
      end
    end
  endfunction

  task automatic clear_ring();
    for (int s = 0; s < 4; s++) begin
      ring_state[s] = 2'd0;
      ring_tag[s]   = 3'd0;
      ring_count[s] = 10'd0;
    end
  endtask

  // Strobes of every kind not yet fired
  function automatic int count_missed();
    longint c;
    count_missed = 0;
    for (int k = 0; k < KINDS; k++) begin
      if (expect_q[k].first(c)) begin
        do begin if (!expect_q[k][c].fired) count_missed++;
            end while (expect_q[k].next(c));
      end
    end
  endfunction

  task automatic run_stream();
    longint c;
    bit     strobe;
    bit     lane;
    int     missed;
    clear_ring();
    make_profiles();
    build_scenario();
    for (int f = 0; f <= LAST_FRAME; f++)
    if (frame_planned[f])
      $display("frame %0d: %0d bursts, planned at cycle %0d", f, burst_count[f], plan_cycle[f]);

    // RESET
    repeat (5) @(negedge clk);

    // RUN
    for (c = 0; c < end_cycle; c++) begin
      @(negedge clk);
      rst = 1'b0;
      ring_cycle(c);
      if (c == slip_cycle) discard_after_slip(1'b0);
      strobe            = strobe_at(c, lane);
      frame_strobe      = strobe;
      frame_strobe_lane = strobe ? lane : 1'($urandom_range(0, 1));
      #0.1;
      check_outputs(c);
      if (tb_slip != (c == slip_cycle + 1)) begin
        errors++;
        $display("ERROR cycle %0d: slip pulse %0d", c, tb_slip);
      end
      count_late += ev_late;
      if (c > WATCHDOG) begin
        $display("FAIL unit_brx: watchdog at cycle %0d", c);
        $finish;
      end
    end

    // RESULT
    missed = count_missed();
    $display("expected %0d, fired reset %0d open %0d close %0d, missed %0d", expected_total,
             count_fired[0], count_fired[1], count_fired[2], missed);
    $display("before word 0 %0d, after word 99999 %0d, late %0d of %0d, discarded %0d",
             count_before, count_after, count_late, expected_late, count_discarded);
    if (missed != 0) errors++;
    if (count_late != expected_late) begin
      errors++;
      $display("ERROR: %0d late strobes counted, %0d expected", count_late, expected_late);
    end
    $display("strobes on words 99998 %0d, 99999 %0d, 0 %0d, 1 %0d", count_edge[0], count_edge[1],
             count_edge[2], count_edge[3]);
    if (expected_total < 1000 || count_before == 0 || count_after == 0 || expected_late == 0 ||
        count_discarded == 0 || count_edge.sum() < 8)
      $display("FAIL unit_brx: scenario did not reach every case");
    else if (errors != 0) $display("FAIL unit_brx: %0d errors", errors);
    else $display("PASS unit_brx");
  endtask

  // FIRST ALIGNMENT WITH QUEUED STROBES
  // Each segment starts from reset, so the first strobe aligns the time base
  // without a slip and every queued strobe stays live. Frame 0 of the free
  // run holds strobes up to the strobe cycle. Frame 1 starts at the strobe,
  // and its first strobes fall on the two-word cycle after the realign cycle.
  localparam int SEGMENTS = 12;
  localparam int LANE0_SEGMENTS = 3;  // the last segments align in lane 0

  longint align_cycle;
  bit     align_lane;
  longint segment_end;
  int     count_align_fire[2][2];  // fired in the cycle after the realign, by strobe and fire lane
  int     count_on_word = 0;  // strobes expected on the word of the realign cycle
  int     late_kind[KINDS];  // late strobes of each kind in this segment
  int     late_kind_max = 0;
  bit     edge_case;
  bit     passed_case;

  // Free-running word u lies in cycle floor(2 u / 3), lane (u mod 3 == 1).
  // After the strobe, word u of the count from word 0 of frame 1 lies in
  // align_cycle + floor(2 (u + align_lane) / 3). A strobe is late when its
  // word lies in the strobe cycle or before it.
  task automatic expect_aligned(int k, int f, longint w, int profile);
    longint u;
    longint c;
    bit     lane;
    bit     live;
    u    = f * FRAME_WORDS + w;
    c    = floor_div(2 * u, 3);
    lane = word_lane(u);
    live = 1'b1;
    if (c < 2) begin
      errors++;
      $display("ERROR: scenario puts a strobe in cycle %0d", c);
    end
    if (c > align_cycle) begin
      u    = (f - 1) * FRAME_WORDS + w + align_lane;
      c    = align_cycle + floor_div(2 * u, 3);
      lane = word_lane(u);
      live = (c > align_cycle);
    end
    if (!live) begin
      expected_late++;
      late_kind[k]++;
    end
    else if (expect_q[k].exists(c)) begin
      errors++;
      $display("ERROR: scenario has two strobes of kind %0d in cycle %0d", k, c);
    end else begin
      expect_q[k][c] = '{lane, profile, f, 1'b0};
      expected_total++;
    end
  endtask

  task automatic clear_expected();
    for (int k = 0; k < KINDS; k++) begin
      expect_q[k].delete();
      late_kind[k] = 0;
    end
    expected_total = 0;
    expected_late  = 0;
  endtask

  // Random profiles and the expected strobes of frames 0 to frames - 1
  task automatic expect_frames(int frames);
    for (int f = 0; f < frames; f++)
      for (int b = 0; b < burst_count[f]; b++) begin
        burst_profile[f][b] = $urandom_range(0, 3);
        for (int k = 0; k < KINDS; k++)
          expect_aligned(k, f, burst_offset[f][b][k], (k == 0) ? burst_profile[f][b] : 0);
      end
  endtask

  // One word of free-running cycle c, either word when it holds two
  function automatic longint word_in_cycle(longint c);
    word_in_cycle = (3 * c + 1) / 2;
    if (floor_div(2 * (word_in_cycle + 1), 3) == c) word_in_cycle += $urandom_range(0, 1);
  endfunction

  // Frame 0 gets a dense run of strobes ending in the strobe cycle or the one
  // before it. Frame 1 starts each kind on one of the two words after the
  // realign cycle, the lanes rotating over the segments. A late segment
  // instead adds strobes that the realign leaves behind (frame 0 after the
  // strobe cycle, words 0 and below of frame 1) and starts frame 1 later.
  // The realign cycle is kept free of strobes, except in the edge case: its
  // second segment puts a reset strobe on the word of that cycle and the next
  // one in lane 1 of the cycle after it, and its third one puts the last
  // reset strobe of frame 0 in that cycle of the free-running count. In
  // brx_realign_passed every segment is late and frame 1 starts each kind on
  // the word of the realign cycle, behind the strobes the realign has passed:
  // one to ten of frame 0 after the strobe cycle and, for about half of the
  // kinds, one two words before the realign word. The realign leaves the
  // queue without the read-ahead those took, so the strobes after the realign
  // word follow bursts of 10 to 14 words, each strobe up to 8 words early, as
  // the lead spread and monitor rules of the commit check allow (M + 1 at
  // least 10). The first one can come two words after the realign word.
  task automatic make_aligned_segment(int s, bit late);
    longint ws;
    longint first_word;
    longint w;
    int     ahead;
    int     behind;
    int     after;
    bit     early;
    longint base;
    clear_expected();
    align_lane     = (s < SEGMENTS - LANE0_SEGMENTS);
    ws             = $urandom_range(3000, 30000);
    align_cycle    = floor_div(2 * ws, 3);
    first_word     = align_lane ? 2 : 3;
    ahead          = $urandom_range(3, 8);
    if (passed_case) behind = $urandom_range(1, 10);
    else behind = late ? $urandom_range(1, 2) : 0;
    after          = 40;

    burst_count[0] = ahead + behind;
    burst_count[1] = after;
    for (int k = 0; k < KINDS; k++) begin
      w = word_in_cycle(align_cycle - $urandom_range(0, 1));
      if (edge_case && s == 2 && k == 0) w = word_in_cycle(align_cycle + 1);
      for (int b = ahead - 1; b >= 0; b--) begin
        burst_offset[0][b][k] = w;
        w -= (b > ahead - 4) ? $urandom_range(2, 5) : $urandom_range(2, 400);
      end
      w = ws + (passed_case ? $urandom_range(10, 3000) : $urandom_range(10, 30000));
      for (int b = ahead; b < ahead + behind; b++) begin
        burst_offset[0][b][k] = w;
        w += passed_case ? $urandom_range(2, 6000) : $urandom_range(2, 30000);
      end
      if (late) w = int'($urandom_range(0, 4)) - 4;
      else w = first_word + ((k + s) % 3 == 2 ? $urandom_range(0, 1) : (k + s) % 3);
      if ((edge_case && s == 1 && k == 0) || passed_case) w = first_word - 1;
      early = passed_case && ($urandom_range(0, 1) == 1);
      if (early) w -= 2;
      base = w;
      for (int b = 0; b < after; b++) begin
        burst_offset[1][b][k] = w;
        if (early && b == 0) begin
          w += 2;
          base = w;
        end else if (passed_case && b < 20) begin
          base += $urandom_range(10, 14);
          w = base - $urandom_range(0, 8);
        end else if (late && !passed_case && b == 0) w = 40 + $urandom_range(0, 20);
        else if (edge_case && s == 1 && k == 0 && b == 0) w += 2;
        else w += (b < 20) ? $urandom_range(2, 5) : $urandom_range(2, 500);
      end
    end
    expect_frames(2);
    segment_end = 0;
    for (int k = 0; k < KINDS; k++)
      if (align_cycle + burst_offset[1][after-1][k] > segment_end)
        segment_end = align_cycle + burst_offset[1][after-1][k];
    segment_end += 100;
  endtask

  // SLIP AFTER THE FIRST ALIGNMENT
  // The first strobe aligns frame 1, and a second one out of place comes a few
  // thousand cycles later, so frames 0 to 2 are planned before the slip and
  // nothing of them may fire after it. Each kind has strobes of frame 1 up to
  // the slip cycle or the one before, then one kind goes on from the realign
  // cycle on the old count and the other two put their next strobe on the word
  // of that cycle in the new frame 2. Frame 2 adds strobes of its own.
  localparam int SLIP_SEGMENTS = 8;

  bit slip_case;
  bit slip_lane;
  int count_slip_old = 0;  // kinds due on the old count in the realign cycle
  int count_slip_new[2] = '{0, 0};  // kinds on the new word, by slip lane

  task automatic make_slip_segment(int s);
    longint ws;
    longint w;
    longint c;
    longint new_word;
    int     head_count;
    int     tail_count;
    bit     old_kind;
    clear_expected();
    slip_lane      = s % 2;
    align_lane     = (s / 2) % 2;
    ws             = $urandom_range(3000, 30000);
    align_cycle    = floor_div(2 * ws, 3);
    slip_cycle     = align_cycle + $urandom_range(2000, 4000);
    dead_cycle     = slip_cycle + 2;  // pk_map marks the slots dead at the end of the slip pulse
    new_word       = slip_lane ? 1 : 2;
    head_count     = $urandom_range(3, 12);
    tail_count     = $urandom_range(1, 6);

    // Frame 1 word u - align_lane lies in cycle align_cycle + floor(2 u / 3)
    burst_count[0] = 0;
    burst_count[1] = head_count + tail_count;
    burst_count[2] = 20;
    for (int k = 0; k < KINDS; k++) begin
      old_kind = (k == s % KINDS);
      c = old_kind ? slip_cycle - 1 : slip_cycle - $urandom_range(0, 1);
      w = word_in_cycle(c - align_cycle) - align_lane;
      for (int b = head_count - 1; b >= 0; b--) begin
        burst_offset[1][b][k] = w;
        w -= (b > head_count - 4) ? $urandom_range(2, 5) : $urandom_range(2, 200);
      end
      if (old_kind) begin
        w = word_in_cycle(slip_cycle + 1 - align_cycle) - align_lane;
        count_slip_old++;
      end else begin
        w = FRAME_WORDS + new_word;
        count_slip_new[slip_lane]++;
      end
      for (int b = head_count; b < head_count + tail_count; b++) begin
        burst_offset[1][b][k] = w;
        w += $urandom_range(2, 5);
      end
      w = $urandom_range(100, 200);
      for (int b = 0; b < burst_count[2]; b++) begin
        burst_offset[2][b][k] = w;
        w += $urandom_range(2, 300);
      end
    end
    expect_frames(3);

    segment_end = 0;
    for (int k = 0; k < KINDS; k++)
      if (expect_q[k].last(c) && c + 100 > segment_end) segment_end = c + 100;
    discard_after_slip(1'b1);
  endtask

  task automatic deliver_aligned(int frames);
    for (int f = 0; f < frames; f++) begin
      ring_state[f] = 2'd2;
      ring_tag[f]   = 3'(f);
      write_frame(f);
    end
  endtask

  task automatic run_aligned(string name);
    int total = 0;
    int total_late = 0;
    int missed = 0;
    bit late;
    bit realign_lane;
    for (int s = 0; s < (slip_case ? SLIP_SEGMENTS : SEGMENTS); s++) begin
      @(negedge clk);
      rst          = 1'b1;
      frame_strobe = 1'b0;
      clear_ring();
      late       = passed_case || (s % 4 == 3);
      slip_cycle = -10;
      dead_cycle = -10;
      if (slip_case) make_slip_segment(s);
      else make_aligned_segment(s, late);
      deliver_aligned(slip_case ? 3 : 2);
      for (int k = 0; k < KINDS; k++) count_on_word += expect_q[k].exists(align_cycle + 1);
      count_late = 0;
      repeat (4) @(negedge clk);

      for (longint c = 0; c < segment_end; c++) begin
        @(negedge clk);
        rst = 1'b0;
        if (c == dead_cycle)
          for (int f = 0; f < 4; f++) if (ring_state[f] != 2'd0) ring_state[f] = 2'd3;
        frame_strobe      = (c == align_cycle) || (c == slip_cycle);
        realign_lane      = (slip_case && c >= slip_cycle) ? slip_lane : align_lane;
        frame_strobe_lane = frame_strobe ? realign_lane : 1'($urandom_range(0, 1));
        #0.1;
        check_outputs(c);
        if (tb_slip != (c == slip_cycle + 1) ||
            tb_realign != (c == align_cycle + 1 || c == slip_cycle + 1) ||
            (tb_realign && tb_realign_lane != realign_lane) ||
            (tb_slip && tb_align_tag != 3'd2)) begin
          errors++;
          $display("ERROR cycle %0d: slip %0d, realign %0d lane %0d tag %0d", c, tb_slip,
                   tb_realign, tb_realign_lane, tb_align_tag);
        end
        if (c == align_cycle + 2) begin
          for (int k = 0; k < KINDS; k++)
            if (expect_q[k].exists(c) && expect_q[k][c].fired)
              count_align_fire[align_lane][expect_q[k][c].lane]++;
        end
        count_late += ev_late;
      end

      if (count_late != expected_late) begin
        errors++;
        $display("ERROR segment %0d: %0d late strobes counted, %0d expected", s, count_late,
                 expected_late);
      end
      $display("segment %0d: strobe in cycle %0d lane %0d, %0d strobes, %0d late, missed %0d", s,
               align_cycle, align_lane, expected_total, expected_late, count_missed());
      missed += count_missed();
      total += expected_total;
      total_late += expected_late;
      for (int k = 0; k < KINDS; k++) if (late_kind[k] > late_kind_max) late_kind_max = late_kind[k];
    end

    // RESULT
    if (missed != 0) errors++;
    $display("expected %0d, fired reset %0d open %0d close %0d, missed %0d, late %0d", total,
             count_fired[0], count_fired[1], count_fired[2], missed, total_late);
    $display("fired after a lane 1 realign in lane 0 %0d, lane 1 %0d; after lane 0 %0d, %0d",
             count_align_fire[1][0], count_align_fire[1][1], count_align_fire[0][0],
             count_align_fire[0][1]);
    $display("on the word of the first realign cycle %0d, discarded %0d", count_on_word,
             count_discarded);
    $display("most late strobes of one kind in a segment %0d", late_kind_max);
    if (slip_case)
      $display("at the slip, on the old count %0d, on the new word after lane 1 %0d, lane 0 %0d",
               count_slip_old, count_slip_new[1], count_slip_new[0]);
    if (slip_case ? (count_discarded < SLIP_SEGMENTS * KINDS || count_slip_old < 4 ||
                     count_slip_new[0] < 4 || count_slip_new[1] < 4) :
        passed_case ? (count_on_word < SEGMENTS * KINDS || total_late < SEGMENTS * KINDS) :
        (count_align_fire[1][0] < 6 || count_align_fire[1][1] < 6 ||
         count_align_fire[0][0] < 1 || count_align_fire[0][1] < 1 || total_late < 3)) begin
      $display("FAIL %s: scenario did not reach every case", name);
      $fatal(1);
    end
    if (errors != 0) begin
      $display("FAIL %s: %0d errors", name, errors);
      $fatal(1);
    end
    $display("PASS %s", name);
  endtask

  initial begin
    string test_name;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "unit_brx";
    void'($urandom(seed));
    count_fired      = '{0, 0, 0};
    count_edge       = '{0, 0, 0, 0};
    count_align_fire = '{'{0, 0}, '{0, 0}};
    edge_case = (test_name == "brx_realign_edge");
    passed_case = (test_name == "brx_realign_passed");
    slip_case = (test_name == "brx_realign_slip");
    if (test_name == "brx_realign" || edge_case || passed_case || slip_case) run_aligned(test_name);
    else run_stream();
    $finish;
  end

endmodule
