`timescale 1ps / 1ps

module pk_brx_model (
    input logic       clk,
    input logic       brx_reset,
    input logic       brx_reset_lane,
    input logic [1:0] brx_profile,
    input logic       brx_lock_open,
    input logic       brx_lock_open_lane,
    input logic       brx_lock_close,
    input logic       brx_lock_close_lane,
    output logic        phy_meas_valid,
    output logic [16:0] phy_meas_word,
    output logic [ 4:0] phy_meas_bit,
    output logic        phy_meas_lane,
    output logic [ 1:0] phy_energy
);
  import pk_tb_pkg::*;

  localparam int DEPTH = 4096;
  localparam int PAIR_WINDOW = 400;  // cycles within which a wrong strobe is matched to its burst
  localparam int ERR_BINS = 9;  // -4..+4 words, larger ones counted apart

  // EXPECTED STROBES PER KIND
  longint exp_cycle[3][DEPTH];
  bit exp_lane[3][DEPTH];
  int exp_prof[3][DEPTH];
  int exp_frame[3][DEPTH];
  int exp_word[3][DEPTH];
  int exp_onu[3][DEPTH];
  int head[3];
  int tail[3];

  // NEXT-EDGE EXPECTATION, FOR THE INVARIANT CHECKER
  logic [2:0] exp_fire = '0;
  logic [2:0] exp_fire_lane = '0;
  logic [1:0] exp_fire_prof = '0;

  // RESULTS
  longint strobes_seen[3];
  longint strobes_exact[3];
  longint strobes_missing[3];
  longint strobes_unexpected[3];
  longint strobes_late[3];  // dropped by a first alignment that passed their words
  longint error_bins[ERR_BINS];
  longint error_large = 0;
  longint crossed[3];  // expected strobes in a neighbouring frame
  bit enabled = 1'b1;
  string kind_name[3] = '{"reset", "open", "close"};

  // PHY MEASUREMENTS
  // Delimiters in bits from word 0 of frame 1, reported in arrival order.
  localparam int MEAS_DEPTH = 4096;
  longint meas_cycle[MEAS_DEPTH];  // cycle of the report
  longint meas_word_cycle[MEAS_DEPTH];  // cycle holding the word
  int meas_word[MEAS_DEPTH];
  int meas_bit[MEAS_DEPTH];
  bit meas_lane[MEAS_DEPTH];
  int meas_head = 0;
  int meas_tail = 0;
  int meas_delay_min = 1;
  int meas_delay_max = 200;
  longint meas_sent = 0;
  int unsigned rng = 32'h1234_5679;

  // LIGHT ON THE FIBER
  // Intervals in bits, kept in order of their start.
  localparam int LIGHT_DEPTH = 4096;
  longint light_start[LIGHT_DEPTH];
  longint light_end[LIGHT_DEPTH];
  int light_head = 0;
  int light_tail = 0;
  longint energy_words = 0;

  initial begin
    clear();
    clear_results();
    phy_meas_valid = 1'b0;
    phy_meas_word = '0;
    phy_meas_bit = '0;
    phy_meas_lane = 1'b0;
    phy_energy = '0;
  end

  function automatic int unsigned rnd();
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return rng;
  endfunction

  function automatic longint floor_div(longint x, longint d);
    if (x >= 0) return x / d;
    return -((-x + d - 1) / d);
  endfunction

  // A cycle that holds word 0 is avoided, because a drift sample and a frame start in one
  // cycle may be taken in either order.
  function automatic bit holds_word0(longint c);
    longint w0 = tb_top.cycle_word(c, 1'b0);
    if (w0 % FRAME_WORDS == 0) return 1'b1;
    if ((c - tb_top.tb_origin) % 2 == 0 && (w0 + 1) % FRAME_WORDS == 0) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void add_meas(longint delim_bits);
    longint index = floor_div(delim_bits, 32);
    longint c;
    longint at;
    int i = meas_tail;
    if (index < 0) return;
    if ((meas_tail + 1) % MEAS_DEPTH == meas_head) begin
      tb_top.fail("PHY measurement queue overflow");
      return;
    end
    c = tb_top.word_cycle(index);
    at = c + meas_delay_min + rnd() % (meas_delay_max - meas_delay_min + 1);
    while (i != meas_head && meas_word_cycle[(i+MEAS_DEPTH-1)%MEAS_DEPTH] > c) begin
      int j = (i + MEAS_DEPTH - 1) % MEAS_DEPTH;
      meas_cycle[i] = meas_cycle[j];
      meas_word_cycle[i] = meas_word_cycle[j];
      meas_word[i] = meas_word[j];
      meas_bit[i] = meas_bit[j];
      meas_lane[i] = meas_lane[j];
      i = j;
    end
    meas_cycle[i] = at;
    meas_word_cycle[i] = c;
    meas_word[i] = int'(index % FRAME_WORDS);
    meas_bit[i] = int'(delim_bits - 32 * index);
    meas_lane[i] = tb_top.word_lane(index);
    meas_tail = (meas_tail + 1) % MEAS_DEPTH;
  endfunction

  // Light from start_bits up to end_bits, inserted in order of start.
  function automatic void add_light(longint start_bits, longint end_bits);
    int i = light_tail;
    if ((light_tail + 1) % LIGHT_DEPTH == light_head) begin
      tb_top.fail("light queue overflow");
      return;
    end
    while (i != light_head && light_start[(i+LIGHT_DEPTH-1)%LIGHT_DEPTH] > start_bits) begin
      int j = (i + LIGHT_DEPTH - 1) % LIGHT_DEPTH;
      light_start[i] = light_start[j];
      light_end[i] = light_end[j];
      i = j;
    end
    light_start[i] = start_bits;
    light_end[i] = end_bits;
    light_tail = (light_tail + 1) % LIGHT_DEPTH;
  endfunction

  // Light of a rogue transmitter over whole words of frame t.
  function automatic void add_rogue(int t, int word, int words);
    longint first = tb_top.word_index(t, word);
    add_light(32 * first, 32 * (first + words));
  endfunction

  function automatic bit lit(longint index);
    for (int i = light_head; i != light_tail; i = (i + 1) % LIGHT_DEPTH) begin
      if (light_start[i] >= 32 * (index + 1)) return 1'b0;
      if (light_end[i] > 32 * index) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Measurements go out one a cycle, in order, never later than 256 cycles after the word
  // and never in a cycle that holds word 0.
  // Variables of a procedural block are static, so they are assigned, not initialized.
  longint next;
  longint first_word;
  bit two_words;

  always @(posedge clk) begin
    next = tb_top.cycle + 1;
    phy_meas_valid <= 1'b0;
    phy_energy <= 2'b00;
    if (tb_top.tb_running && !tb_top.rst) begin
      if (meas_head != meas_tail && meas_cycle[meas_head] <= next) begin
        if (holds_word0(next) && next < meas_word_cycle[meas_head] + 256) begin
          meas_cycle[meas_head] = next + 1;
        end else begin
          if (next > meas_word_cycle[meas_head] + 256)
            tb_top.fail($sformatf("PHY measurement of word %0d given %0d cycles after its word",
                                  meas_word[meas_head], next - meas_word_cycle[meas_head]));
          phy_meas_valid <= 1'b1;
          phy_meas_word <= meas_word[meas_head][16:0];
          phy_meas_bit <= meas_bit[meas_head][4:0];
          phy_meas_lane <= meas_lane[meas_head];
          meas_sent++;
          meas_head = (meas_head + 1) % MEAS_DEPTH;
        end
      end
      if (light_head != light_tail) begin
        first_word = tb_top.cycle_word(next, 1'b0);
        two_words = ((next - tb_top.tb_origin) % 2) == 0;
        while (light_head != light_tail && light_end[light_head] <= 32 * first_word)
          light_head = (light_head + 1) % LIGHT_DEPTH;
        phy_energy[0] <= lit(first_word);
        phy_energy[1] <= two_words && lit(first_word + 1);
        energy_words += lit(first_word) + (two_words && lit(first_word + 1));
      end
    end
  end

  function automatic void clear();
    for (int k = 0; k < 3; k++) begin
      head[k] = 0;
      tail[k] = 0;
    end
    meas_head = 0;
    meas_tail = 0;
    light_head = 0;
    light_tail = 0;
  endfunction

  function automatic void clear_results();
    for (int k = 0; k < 3; k++) begin
      strobes_seen[k] = 0;
      strobes_exact[k] = 0;
      strobes_missing[k] = 0;
      strobes_unexpected[k] = 0;
      strobes_late[k] = 0;
      crossed[k] = 0;
    end
    for (int i = 0; i < ERR_BINS; i++) error_bins[i] = 0;
    error_large = 0;
  endfunction

  function automatic int pending(int k);
    return (tail[k] - head[k] + DEPTH) % DEPTH;
  endfunction

  function automatic void move(int k, int to, int from);
    exp_cycle[k][to] = exp_cycle[k][from];
    exp_lane[k][to] = exp_lane[k][from];
    exp_prof[k][to] = exp_prof[k][from];
    exp_frame[k][to] = exp_frame[k][from];
    exp_word[k][to] = exp_word[k][from];
    exp_onu[k][to] = exp_onu[k][from];
  endfunction

  // Inserts in time order; strobes of a later map normally land at the tail.
  function automatic void add(int k, int t, int w, int prof, int onu);
    longint index = tb_top.word_index(t, w);
    longint c = tb_top.word_cycle(index);
    int i = tail[k];
    if (pending(k) == DEPTH - 1) begin
      tb_top.fail("strobe queue overflow");
      return;
    end
    while (i != head[k] && exp_cycle[k][(i+DEPTH-1)%DEPTH] > c) begin
      int j = (i + DEPTH - 1) % DEPTH;
      move(k, i, j);
      i = j;
    end
    if (w < 0 || w >= FRAME_WORDS) crossed[k]++;
    exp_cycle[k][i] = c;
    exp_lane[k][i] = tb_top.word_lane(index);
    exp_prof[k][i] = prof;
    exp_frame[k][i] = t;
    exp_word[k][i] = w;
    exp_onu[k][i] = onu;
    tail[k] = (tail[k] + 1) % DEPTH;
  endfunction

  // First alignment with strobe cycle s, the time base of the testbench already moved to it.
  // Strobes due after s take the new count, and those it puts in cycle s or before are late.
  function automatic void realign(longint s);
    for (int k = 0; k < 3; k++) begin
      int kept = head[k];
      for (int i = head[k]; i != tail[k]; i = (i + 1) % DEPTH) begin
        if (exp_cycle[k][i] > s) begin
          longint index = tb_top.word_index(exp_frame[k][i], exp_word[k][i]);
          exp_cycle[k][i] = tb_top.word_cycle(index);
          exp_lane[k][i] = tb_top.word_lane(index);
          if (exp_cycle[k][i] <= s) begin
            strobes_late[k]++;
            continue;
          end
        end
        move(k, kept, i);
        kept = (kept + 1) % DEPTH;
      end
      tail[k] = kept;
    end
  endfunction

  function automatic void map_delivered(int slot);
    int t = tb_top.sink.map_frame[slot];
    int e = tb_top.epoch_of_map(t);
    for (int b = 0; b < tb_top.sink.map_nburst[slot]; b++) begin
      int p = tb_top.sink.burst_prof[slot][b];
      profile_t pr = tb_top.ep_prof[e][p];
      int d = tb_top.sink.burst_start[slot][b] + pr.guard + pr.preamble;
      int o = tb_top.sink.burst_onu[slot][b];
      add(SK_RESET, t, d - pr.reset_lead, p, o);
      add(SK_OPEN, t, d - pr.open_lead, p, o);
      add(SK_CLOSE, t, d + pr.close_lag, p, o);
    end
    for (int w = 0; w < tb_top.sink.map_nwin[slot]; w++) begin
      // a window is strobed as one long burst of profile 0 from its opening word
      profile_t pr = tb_top.ep_prof[e][0];
      int ew = (tb_top.ep_eqdmax[e] + 31) / 32;
      int b = prof_overhead(pr) + 8;
      int len = ew + tb_top.ep_resp[e] + b;
      int open = tb_top.sink.win_start[slot][w] - ew;
      int o = tb_top.sink.win_onu[slot][w];
      if (tb_top.sink.win_kind[slot][w] == RT_DISCOVERY) len += tb_top.ep_spread[e];
      add(SK_RESET, t, open + pr.guard + pr.preamble - pr.reset_lead, 0, o);
      add(SK_OPEN, t, open + pr.guard + pr.preamble - pr.open_lead, 0, o);
      add(SK_CLOSE, t, open + len - b + pr.guard + pr.preamble + pr.close_lag, 0, o);
    end
  endfunction

  function automatic void record_error(longint err);
    if (err >= -4 && err <= 4) error_bins[err+4]++;
    else error_large++;
  endfunction

  function automatic void check(int k, bit seen, bit lane, int prof);
    longint now = tb_top.cycle;

    // expected strobes that passed unseen
    while (pending(k) > 0 && exp_cycle[k][head[k]] < now - PAIR_WINDOW) begin
      strobes_missing[k]++;
      tb_top.fail($sformatf("%s strobe of ONU %0d for frame %0d missing at cycle %0d lane %0d",
                            kind_name[k], exp_onu[k][head[k]], exp_frame[k][head[k]],
                            exp_cycle[k][head[k]], exp_lane[k][head[k]]));
      head[k] = (head[k] + 1) % DEPTH;
    end
    if (!seen) return;

    strobes_seen[k]++;
    if (pending(k) > 0 && exp_cycle[k][head[k]] <= now + PAIR_WINDOW) begin
      int h = head[k];
      longint err = tb_top.cycle_word(now, lane) - tb_top.cycle_word(exp_cycle[k][h], exp_lane[k][h]);
      record_error(err);
      if (err == 0) strobes_exact[k]++;
      else
        tb_top.fail($sformatf("%s strobe of ONU %0d for frame %0d off by %0d words (cycle %0d lane %0d, expected cycle %0d lane %0d)",
                              kind_name[k], exp_onu[k][h], exp_frame[k][h], err, now, lane,
                              exp_cycle[k][h], exp_lane[k][h]));
      if (k == SK_RESET && prof != exp_prof[k][h])
        tb_top.fail($sformatf("reset strobe of ONU %0d for frame %0d has profile %0d, expected %0d",
                              exp_onu[k][h], exp_frame[k][h], prof, exp_prof[k][h]));
      head[k] = (head[k] + 1) % DEPTH;
    end else begin
      strobes_unexpected[k]++;
      tb_top.fail($sformatf("unexpected %s strobe at cycle %0d lane %0d", kind_name[k], now, lane));
    end
  endfunction

  always @(posedge clk) begin
    if (enabled && !tb_top.rst) begin
      check(SK_RESET, brx_reset, brx_reset_lane, brx_profile);
      check(SK_OPEN, brx_lock_open, brx_lock_open_lane, 0);
      check(SK_CLOSE, brx_lock_close, brx_lock_close_lane, 0);
    end
    for (int k = 0; k < 3; k++) begin
      if (pending(k) > 0 && exp_cycle[k][head[k]] == tb_top.cycle + 1) begin
        exp_fire[k] <= 1'b1;
        exp_fire_lane[k] <= exp_lane[k][head[k]];
        if (k == SK_RESET) exp_fire_prof <= exp_prof[k][head[k]][1:0];
      end else begin
        exp_fire[k] <= 1'b0;
        exp_fire_lane[k] <= 1'b0;
      end
    end
  end

  function automatic void print_summary();
    $display("strobes   seen      exact     missing   unexpected");
    for (int k = 0; k < 3; k++)
      $display("%-8s  %-8d  %-8d  %-8d  %-8d", kind_name[k], strobes_seen[k], strobes_exact[k],
               strobes_missing[k], strobes_unexpected[k]);
    $display("strobe error in words: -4:%0d -3:%0d -2:%0d -1:%0d 0:%0d +1:%0d +2:%0d +3:%0d +4:%0d beyond:%0d",
             error_bins[0], error_bins[1], error_bins[2], error_bins[3], error_bins[4],
             error_bins[5], error_bins[6], error_bins[7], error_bins[8], error_large);
  endfunction

endmodule
