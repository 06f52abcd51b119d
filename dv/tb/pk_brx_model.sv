`timescale 1ps / 1ps

module pk_brx_model (
    input logic       clk,
    input logic       brx_reset,
    input logic       brx_reset_lane,
    input logic [1:0] brx_profile,
    input logic       brx_lock_open,
    input logic       brx_lock_open_lane,
    input logic       brx_lock_close,
    input logic       brx_lock_close_lane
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
  longint error_bins[ERR_BINS];
  longint error_large = 0;
  longint crossed[3];  // expected strobes in a neighbouring frame
  bit enabled = 1'b1;
  string kind_name[3] = '{"reset", "open", "close"};

  initial begin
    clear();
    clear_results();
  end

  function automatic void clear();
    for (int k = 0; k < 3; k++) begin
      head[k] = 0;
      tail[k] = 0;
    end
  endfunction

  function automatic void clear_results();
    for (int k = 0; k < 3; k++) begin
      strobes_seen[k] = 0;
      strobes_exact[k] = 0;
      strobes_missing[k] = 0;
      strobes_unexpected[k] = 0;
      crossed[k] = 0;
    end
    for (int i = 0; i < ERR_BINS; i++) error_bins[i] = 0;
    error_large = 0;
  endfunction

  function automatic int pending(int k);
    return (tail[k] - head[k] + DEPTH) % DEPTH;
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
      exp_cycle[k][i] = exp_cycle[k][j];
      exp_lane[k][i] = exp_lane[k][j];
      exp_prof[k][i] = exp_prof[k][j];
      exp_frame[k][i] = exp_frame[k][j];
      exp_onu[k][i] = exp_onu[k][j];
      i = j;
    end
    if (w < 0 || w >= FRAME_WORDS) crossed[k]++;
    exp_cycle[k][i] = c;
    exp_lane[k][i] = tb_top.word_lane(index);
    exp_prof[k][i] = prof;
    exp_frame[k][i] = t;
    exp_onu[k][i] = onu;
    tail[k] = (tail[k] + 1) % DEPTH;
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
