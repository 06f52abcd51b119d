`timescale 1ps / 1ps

module pk_onu_pop (
    input logic clk
);
  import pk_tb_pkg::*;

  localparam longint OCC_MAX = (1 << 24) - 1;
  localparam longint OCC_FULL = 4_000_000;  // saturated queue, never drains within a test

  // ONUS
  int unsigned rtt_bits[256];
  int unsigned eqd_req[256];  // required EqD, so that round trip plus EqD is T_EQ
  int unsigned eqd_cur[256];
  int drift_bits[256];  // fixed offset of the arrival, late when positive
  int unsigned eqd_req_next[256];  // a fiber change taking effect with the next EqD update
  bit req_change[256];
  bit eqd_check[256];  // updates must carry eqd_req; off for ranged and drifting ONUs
  longint eqd_updates_seen = 0;
  int eqd_update_frame[256];  // map frame of the last EqD update seen
  int req_switch_frame[256];  // frame from which eqd_req_next holds, -1 before

  // EQD HISTORY
  // Updates apply from the frame of their map, and a map is delivered ahead of
  // the frames before it have been sent, so every ONU keeps its recent updates.
  localparam int EQD_HIST = 8;
  int unsigned eqd_base[256];
  int eqd_hist_frame[256][EQD_HIST];
  int unsigned eqd_hist_value[256][EQD_HIST];
  int eqd_hist_count[256];
  bit keep_eqd = 1'b0;  // the ONUs keep their EqD across a reset of the block

  // DRIFT
  // A drifting round trip grows by drift_rate millibits per frame from word
  // drift_origin on, on top of what it had drifted before.
  longint drift_rate[256];
  longint drift_done[256];
  longint drift_origin[256];

  // ARRIVAL STEP
  // The arrival jumps by step_bits for every word from step_index on. An arrival is worked
  // out when its map is delivered, so a step is set before the maps it reaches are
  // delivered, and it then lands while the bursts of earlier maps are still due. With
  // step_frame set, the delivery of that frame's map places the step step_lead words ahead
  // of the delimiter of the ONU's first burst from word step_from on.
  int step_bits[256];
  longint step_index[256];
  int step_frame[256];  // -1 when no step waits for its map
  int step_from[256];
  int step_lead[256];
  int step_pending[256];

  // WINDOW ANSWERS AND SILENCE
  bit range_answer[256];  // answers its ranging grants
  bit range_double[256];  // answers a ranging grant twice
  bit disc_answer[256];  // answers discovery grants
  bit silent[256];  // sends nothing, so its bursts go missing
  longint answers_sent = 0;
  longint disc_answers_sent = 0;
  int last_answer_onu = -1;
  longint last_answer_delim = 0;

  // The PHY measurement and energy are driven by the burst-receiver model. Every honest
  // ONU's delimiter is measured, because a burst without one counts as missing and a run
  // of them suspends the ONU.
  bit meas_on = 1'b1;
  bit energy_on = 1'b0;

  // ALLOCATION QUEUES
  longint occ[1024];
  bit saturated[1024];
  int unsigned load[1024];  // words per frame, 6 fractional bits
  int unsigned load_acc[1024];
  int backlog_run[1024];  // first run that counts a saturated report, -1 before
  bit reports_on = 1'b1;
  int report_delay = 64;  // cycles from burst end to report
  longint reports_made = 0;
  longint bursts_sent = 0;
  int unsigned rng;

  // BURST EVENTS
  localparam int EVENTS = 4096;
  longint ev_cycle[EVENTS];
  int ev_slot[EVENTS];
  int ev_burst[EVENTS];
  longint ev_offset[EVENTS];  // arrival offset in bits
  int ev_head = 0;
  int ev_tail = 0;

  // ARRIVALS, FOR THE INVARIANT CHECKER
  logic arr_valid = 1'b0;
  longint arr_start_bits = 0;
  longint arr_end_bits = 0;
  longint arr_guard_bits = 0;
  longint arr_offset_bits = 0;  // arrival less its planned place
  int arr_onu = 0;

  function automatic void seed_rng(int unsigned s);
    rng = s | 1;
  endfunction

  function automatic int unsigned rnd();
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return rng;
  endfunction

  function automatic void clear();
    ev_head = 0;
    ev_tail = 0;
    for (int o = 0; o < 256; o++) begin
      if (!keep_eqd) begin
        eqd_cur[o] = 0;
        eqd_base[o] = 0;
        eqd_hist_count[o] = 0;
      end else begin
        eqd_base[o] = eqd_at(o, 32'h7FFF_FFFF);
        eqd_hist_count[o] = 0;
      end
      drift_bits[o] = 0;
      drift_rate[o] = 0;
      drift_done[o] = 0;
      drift_origin[o] = 0;
      step_bits[o] = 0;
      step_index[o] = 0;
      step_frame[o] = -1;
      req_change[o] = 1'b0;
      req_switch_frame[o] = -1;
      eqd_update_frame[o] = -1;
      eqd_check[o] = 1'b1;
      range_answer[o] = 1'b1;
      range_double[o] = 1'b0;
      disc_answer[o] = 1'b0;
      silent[o] = 1'b0;
    end
    for (int a = 0; a < 1024; a++) begin
      occ[a] = 0;
      saturated[a] = 1'b0;
      load[a] = 0;
      load_acc[a] = 0;
      backlog_run[a] = -1;
    end
  endfunction

  // EqD held in frame t.
  function automatic int unsigned eqd_at(int o, int t);
    int unsigned value = eqd_base[o];
    for (int i = 0; i < eqd_hist_count[o]; i++) if (eqd_hist_frame[o][i] <= t) value = eqd_hist_value[o][i];
    return value;
  endfunction

  function automatic void eqd_record(int o, int t, int unsigned value);
    if (eqd_hist_count[o] == EQD_HIST) begin
      eqd_base[o] = eqd_hist_value[o][0];
      for (int i = 1; i < EQD_HIST; i++) begin
        eqd_hist_frame[o][i-1] = eqd_hist_frame[o][i];
        eqd_hist_value[o][i-1] = eqd_hist_value[o][i];
      end
      eqd_hist_count[o]--;
    end
    eqd_hist_frame[o][eqd_hist_count[o]] = t;
    eqd_hist_value[o][eqd_hist_count[o]] = value;
    eqd_hist_count[o]++;
  endfunction

  // An EqD the ONU already holds, kept across resets of the block from now on.
  function automatic void hold_eqd(int o, int unsigned value);
    keep_eqd = 1'b1;
    eqd_base[o] = value;
    eqd_hist_count[o] = 0;
  endfunction

  // Required EqD in frame t, before drift.
  function automatic int unsigned eqd_req_at(int o, int t);
    if (req_change[o] && req_switch_frame[o] >= 0 && t >= req_switch_frame[o]) return eqd_req_next[o];
    return eqd_req[o];
  endfunction

  function automatic longint step_at(int o, longint index);
    return (step_bits[o] != 0 && index >= step_index[o]) ? step_bits[o] : 0;
  endfunction

  // Drift of the round trip in bits at a continuous word index.
  function automatic longint drift_at(int o, longint index);
    longint d = drift_done[o] + drift_bits[o] + step_at(o, index);
    if (drift_rate[o] != 0 && index > drift_origin[o])
      d += ((index - drift_origin[o]) * drift_rate[o]) / (longint'(FRAME_WORDS) * 1000);
    return d;
  endfunction

  // Starts a new drift rate from the current word on.
  function automatic void set_drift(int o, longint millibits_per_frame);
    longint now = tb_top.cycle_word(tb_top.cycle, 1'b0);
    drift_done[o] = drift_at(o, now) - drift_bits[o];
    drift_origin[o] = now;
    drift_rate[o] = millibits_per_frame;
  endfunction

  function automatic void arrival_step(int o, int bits, longint index);
    step_bits[o] = bits;
    step_index[o] = index;
    step_frame[o] = -1;
  endfunction

  function automatic void arrival_step_in_burst(int o, int bits, int t, int from, int lead);
    step_bits[o] = 0;
    step_frame[o] = t;
    step_from[o] = from;
    step_lead[o] = lead;
    step_pending[o] = bits;
  endfunction

  // Required EqD now, drift included: the value a ranging should give.
  function automatic longint eqd_true(int o, longint index);
    return longint'(eqd_req_at(o, tb_top.tb_frame)) - drift_at(o, index);
  endfunction

  // Spreads round trips over the T_EQ budget and derives the required EqD of every ONU.
  function automatic void place_onus(int t_eq_words);
    for (int o = 0; o < 256; o++) begin
      rtt_bits[o] = 1000 + rnd() % (32 * t_eq_words - 2000);
      eqd_req[o] = 32 * t_eq_words - rtt_bits[o];
    end
  endfunction

  function automatic void saturate(int a);
    saturated[a] = 1'b1;
    occ[a] = OCC_FULL;
  endfunction

  function automatic void unsaturate(int a);
    saturated[a] = 1'b0;
    occ[a] = 0;
    backlog_run[a] = -1;
  endfunction

  // The ONU's allocations stop counting as backlogged until a new report is seen.
  function automatic void forget_backlog(int first, int count);
    for (int a = first; a < first + count; a++) backlog_run[a] = -1;
  endfunction

  function automatic bit [63:0] report_beat(int a, int o, int tag, longint q);
    bit [63:0] beat = '0;
    beat[11:0] = a[11:0];
    beat[23:16] = o[7:0];
    beat[26:24] = tag[2:0];
    beat[55:32] = (q > OCC_MAX) ? OCC_MAX[23:0] : q[23:0];
    return beat;
  endfunction

  // An ONU waiting for a new EqD is out of service, so its reports do not make it backlogged.
  function automatic void report_seen(bit [63:0] beat, int run);
    int a = beat[11:0];
    if (req_change[beat[23:16]]) return;
    if (a < 1024 && saturated[a] && beat[55:32] >= OCC_FULL / 2 && backlog_run[a] < 0)
      backlog_run[a] = run;
  endfunction

  // A delivered map: EqD updates take effect from its own frame, bursts go on the queue,
  // and the arrivals of its bursts and window answers go to the receiver model.
  function automatic void map_delivered(int slot);
    int t = tb_top.sink.map_frame[slot];
    int e = tb_top.epoch_of_map(t);
    for (int i = 0; i < tb_top.sink.map_neqd[slot]; i++) begin
      int o = tb_top.sink.eqd_onu[slot][i];
      int unsigned value = tb_top.sink.eqd_value[slot][i];
      if (eqd_check[o]) begin
        int unsigned want = req_change[o] ? eqd_req_next[o] : eqd_req[o];
        if (value != want)
          tb_top.fail($sformatf("map %0d EqD update for ONU %0d carries %0d bits, expected %0d", t, o,
                                value, want));
      end
      if (req_change[o] && req_switch_frame[o] < 0) req_switch_frame[o] = t;
      eqd_record(o, t, value);
      eqd_update_frame[o] = t;
      eqd_updates_seen++;
    end
    for (int b = 0; b < tb_top.sink.map_nburst[slot]; b++) begin
      int o = tb_top.sink.burst_onu[slot][b];
      int s = tb_top.sink.burst_start[slot][b];
      int l = tb_top.sink.burst_len[slot][b];
      profile_t pr = tb_top.ep_prof[e][tb_top.sink.burst_prof[slot][b]];
      longint delim = tb_top.word_index(t, s + pr.guard + pr.preamble);
      longint offset;
      longint first = tb_top.word_index(t, s + pr.guard);
      longint last = tb_top.word_index(t, s + l);
      if (step_frame[o] == t && s >= step_from[o]) arrival_step(o, step_pending[o], delim - step_lead[o]);
      offset = longint'(eqd_at(o, t)) - longint'(eqd_req_at(o, t)) + drift_at(o, delim);
      if (silent[o]) continue;
      if ((ev_tail + 1) % EVENTS == ev_head) begin
        tb_top.fail("ONU burst queue overflow");
        return;
      end
      ev_cycle[ev_tail] = tb_top.word_cycle(tb_top.word_index(t, s + l - 1)) + report_delay;
      ev_slot[ev_tail] = slot;
      ev_burst[ev_tail] = b;
      ev_offset[ev_tail] = offset;
      ev_tail = (ev_tail + 1) % EVENTS;
      if (meas_on) tb_top.brx.add_meas(32 * delim + offset);
      // a step inside the burst splits its light at the step word
      if (energy_on && step_at(o, first) != step_at(o, last)) begin
        tb_top.brx.add_light(32 * first + offset - step_at(o, delim) + step_at(o, first),
                             32 * step_index[o] + offset - step_at(o, delim) + step_at(o, first));
        tb_top.brx.add_light(32 * step_index[o] + offset - step_at(o, delim) + step_at(o, last),
                             32 * last + offset - step_at(o, delim) + step_at(o, last));
      end else if (energy_on)
        tb_top.brx.add_light(32 * first + offset, 32 * last + offset);
    end
    for (int w = 0; w < tb_top.sink.map_nwin[slot]; w++) window_answers(slot, w, t, e);
  endfunction

  // Every ONU answers a window grant with EqD 0, so its delimiter comes early by its
  // whole required EqD, and later by the response time and its random spread.
  function automatic void window_answers(int slot, int w, int t, int e);
    profile_t pr = tb_top.ep_prof[e][0];
    int g = tb_top.sink.win_start[slot][w];
    longint d_r = tb_top.word_index(t, g + pr.guard + pr.preamble + tb_top.ep_resp[e]);
    for (int o = 0; o < 256; o++) begin
      int answers = 0;
      int spread = 0;
      if (silent[o]) continue;
      if (tb_top.sink.win_kind[slot][w] == RT_RANGING) begin
        if (o != tb_top.sink.win_onu[slot][w] || !range_answer[o]) continue;
        answers = range_double[o] ? 2 : 1;
      end else begin
        if (!disc_answer[o]) continue;
        answers = 1;
        spread = rnd() % (tb_top.ep_spread[e] + 1);
      end
      for (int i = 0; i < answers; i++) begin
        // a double answer repeats the burst 16 words later
        longint index = d_r + spread + 16 * i;
        longint delim = 32 * index - longint'(eqd_req_at(o, t)) + drift_at(o, index);
        if (meas_on) tb_top.brx.add_meas(delim);
        if (energy_on) tb_top.brx.add_light(delim - 32 * pr.preamble, delim + 32 * (pr.delim + 8));
        if (tb_top.sink.win_kind[slot][w] == RT_RANGING) answers_sent++;
        else disc_answers_sent++;
        last_answer_onu = o;
        last_answer_delim = delim;
      end
    end
  endfunction

  task automatic transmit(int slot, int b, longint offset);
    int t = tb_top.sink.map_frame[slot];
    int o = tb_top.sink.burst_onu[slot][b];
    int s = tb_top.sink.burst_start[slot][b];
    int l = tb_top.sink.burst_len[slot][b];
    int e = tb_top.epoch_of_map(t);
    int guard = tb_top.ep_prof[e][tb_top.sink.burst_prof[slot][b]].guard;

    eqd_cur[o] = eqd_at(o, t);
    if (req_change[o] && req_switch_frame[o] >= 0 && t >= req_switch_frame[o]) begin
      eqd_req[o] = eqd_req_next[o];
      req_change[o] = 1'b0;
      req_switch_frame[o] = -1;
    end
    bursts_sent++;

    arr_valid <= 1'b1;
    arr_onu <= o;
    arr_start_bits <= 32 * tb_top.word_index(t, s + guard) + offset;
    arr_end_bits <= 32 * tb_top.word_index(t, s + l) + offset;
    arr_guard_bits <= 32 * guard;
    arr_offset_bits <= offset;

    for (int i = 0; i < tb_top.sink.burst_count[slot][b]; i++) begin
      int g = tb_top.sink.burst_first[slot][b] + i;
      int a = tb_top.sink.grant_alloc[slot][g];
      int len = tb_top.sink.grant_len[slot][g];
      if (!saturated[a]) occ[a] = (occ[a] > len) ? occ[a] - len : 0;
      if (reports_on) begin
        tb_top.rpt.push(report_beat(a, o, t, occ[a]));
        reports_made++;
      end
    end
  endtask

  always @(posedge clk) begin
    arr_valid <= 1'b0;

    // traffic at each frame start
    if (tb_top.frame_start_now) begin
      for (int a = 0; a < 1024; a++) begin
        if (load[a] != 0 && !saturated[a]) begin
          load_acc[a] += load[a];
          occ[a] += load_acc[a] >> 6;
          load_acc[a] &= 63;
          if (occ[a] > OCC_MAX) occ[a] = OCC_MAX;
        end
      end
    end

    if (ev_head != ev_tail && ev_cycle[ev_head] <= tb_top.cycle) begin
      transmit(ev_slot[ev_head], ev_burst[ev_head], ev_offset[ev_head]);
      ev_head = (ev_head + 1) % EVENTS;
    end
  end

endmodule
