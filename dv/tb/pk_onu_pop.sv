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
  int unsigned eqd_next[256];
  int eqd_next_frame[256];
  int drift_bits[256];
  int unsigned eqd_req_next[256];  // a fiber change taking effect with the next EqD update
  bit req_change[256];
  int eqd_update_frame[256];  // map frame of the last EqD update seen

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
  int ev_head = 0;
  int ev_tail = 0;

  // ARRIVALS, FOR THE INVARIANT CHECKER
  logic arr_valid = 1'b0;
  longint arr_start_bits = 0;
  longint arr_end_bits = 0;
  longint arr_guard_bits = 0;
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
      eqd_cur[o] = 0;
      eqd_next_frame[o] = -1;
      drift_bits[o] = 0;
      req_change[o] = 1'b0;
      eqd_update_frame[o] = -1;
    end
    for (int a = 0; a < 1024; a++) begin
      occ[a] = 0;
      saturated[a] = 1'b0;
      load[a] = 0;
      load_acc[a] = 0;
      backlog_run[a] = -1;
    end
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

  // A delivered map: EqD updates take effect from its own frame, bursts go on the queue.
  function automatic void map_delivered(int slot);
    int t = tb_top.sink.map_frame[slot];
    for (int i = 0; i < tb_top.sink.map_neqd[slot]; i++) begin
      int o = tb_top.sink.eqd_onu[slot][i];
      int unsigned want = req_change[o] ? eqd_req_next[o] : eqd_req[o];
      if (tb_top.sink.eqd_value[slot][i] != want)
        tb_top.fail($sformatf("map %0d EqD update for ONU %0d carries %0d bits, expected %0d", t, o,
                              tb_top.sink.eqd_value[slot][i], want));
      eqd_next[o] = tb_top.sink.eqd_value[slot][i];
      eqd_next_frame[o] = t;
      eqd_update_frame[o] = t;
    end
    for (int b = 0; b < tb_top.sink.map_nburst[slot]; b++) begin
      int s = tb_top.sink.burst_start[slot][b];
      int l = tb_top.sink.burst_len[slot][b];
      if ((ev_tail + 1) % EVENTS == ev_head) begin
        tb_top.fail("ONU burst queue overflow");
        return;
      end
      ev_cycle[ev_tail] = tb_top.word_cycle(tb_top.word_index(t, s + l - 1)) + report_delay;
      ev_slot[ev_tail] = slot;
      ev_burst[ev_tail] = b;
      ev_tail = (ev_tail + 1) % EVENTS;
    end
  endfunction

  task automatic transmit(int slot, int b);
    int t = tb_top.sink.map_frame[slot];
    int o = tb_top.sink.burst_onu[slot][b];
    int s = tb_top.sink.burst_start[slot][b];
    int l = tb_top.sink.burst_len[slot][b];
    int e = tb_top.epoch_of_map(t);
    int guard = tb_top.ep_prof[e][tb_top.sink.burst_prof[slot][b]].guard;
    longint offset;

    if (eqd_next_frame[o] >= 0 && t >= eqd_next_frame[o]) begin
      eqd_cur[o] = eqd_next[o];
      eqd_next_frame[o] = -1;
      if (req_change[o]) begin
        eqd_req[o] = eqd_req_next[o];
        req_change[o] = 1'b0;
      end
    end
    offset = longint'(eqd_cur[o]) - longint'(eqd_req[o]) + drift_bits[o];
    bursts_sent++;

    arr_valid <= 1'b1;
    arr_onu <= o;
    arr_start_bits <= 32 * tb_top.word_index(t, s + guard) + offset;
    arr_end_bits <= 32 * tb_top.word_index(t, s + l) + offset;
    arr_guard_bits <= 32 * guard;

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
      transmit(ev_slot[ev_head], ev_burst[ev_head]);
      ev_head = (ev_head + 1) % EVENTS;
    end
  end

endmodule
