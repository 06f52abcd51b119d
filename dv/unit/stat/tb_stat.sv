`timescale 1ns / 1ps
`include "pk_defs.vh"

module tb_stat;

  localparam int NUM_ALLOC = 1024;
  localparam int USED_ALLOC = 64;  // traffic goes to these, so counters build up
  localparam longint BOUND = 4096;  // cycles from an event to its update
  localparam longint MAX48 = 64'hFFFF_FFFF_FFFF;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #0.9375 clk = !clk;

  // DUT PORTS
  logic        stat_init_done;
  logic        map_valid = 1'b0;
  logic        map_ready = 1'b0;
  logic [63:0] map_data = '0;
  logic        rx_valid = 1'b0;
  logic [ 7:0] rx_onu = '0;
  logic [ 2:0] rx_tag = '0;
  logic [ 1:0] rx_slot = '0;
  logic [ 9:0] rx_first = '0;
  logic [ 4:0] rx_count = '0;
  logic        ring_rd_en;
  logic [ 1:0] ring_rd_slot;
  logic [ 9:0] ring_rd_index;
  logic        ring_rd_gnt = 1'b0;
  logic [63:0] ring_rd_data = '0;
  logic        stat_req = 1'b0;
  logic [ 1:0] stat_op = '0;
  logic [ 9:0] stat_index = '0;
  logic        stat_sel = 1'b0;
  logic        stat_ack;
  logic [47:0] stat_rdata;
  logic        stat_busy;

  pk_stat dut (
      .clk           (clk),
      .rst           (rst),
      .stat_init_done(stat_init_done),
      .map_valid     (map_valid),
      .map_ready     (map_ready),
      .map_data      (map_data),
      .rx_valid      (rx_valid),
      .rx_onu        (rx_onu),
      .rx_tag        (rx_tag),
      .rx_slot       (rx_slot),
      .rx_first      (rx_first),
      .rx_count      (rx_count),
      .ring_rd_en    (ring_rd_en),
      .ring_rd_slot  (ring_rd_slot),
      .ring_rd_index (ring_rd_index),
      .ring_rd_gnt   (ring_rd_gnt),
      .ring_rd_data  (ring_rd_data),
      .stat_req      (stat_req),
      .stat_op       (stat_op),
      .stat_index    (stat_index),
      .stat_sel      (stat_sel),
      .stat_ack      (stat_ack),
      .stat_rdata    (stat_rdata),
      .stat_busy     (stat_busy)
  );

  int errors = 0;
  int checks = 0;
  string phase = "start";

  task automatic check(input bit cond, input string what);
    checks++;
    if (!cond) begin
      errors++;
      $display("ERROR [%s] %s at %0t", phase, what, $time);
    end
  endtask

  task automatic check_eq(input logic [63:0] got, input logic [63:0] exp, input string what);
    checks++;
    if (got !== exp) begin
      errors++;
      $display("ERROR [%s] %s: got 0x%0h, expected 0x%0h at %0t", phase, what, got, exp, $time);
    end
  endtask

  longint cyc = 0;
  always @(posedge clk) cyc <= cyc + 1;

  // REFERENCE MODEL
  // Counters as the specification defines them, plus a log of every update with its event time so
  // that a read during traffic can be bounded.
  typedef struct {
    longint t;
    longint words;
  } upd_t;

  longint model[2][NUM_ALLOC];
  upd_t   log_q[2][NUM_ALLOC][$];
  longint clear_req[NUM_ALLOC];  // request and latest possible effect of the last clear
  longint clear_end[NUM_ALLOC];

  function automatic void model_add(input int sel, input int alloc, input longint words);
    upd_t u;
    model[sel][alloc] = (model[sel][alloc] + words > MAX48) ? MAX48 : model[sel][alloc] + words;
    u.t = cyc;
    u.words = words;
    log_q[sel][alloc].push_back(u);
  endfunction

  function automatic void model_clear(input int alloc, input longint t0, input longint t1);
    model[0][alloc] = 0;
    model[1][alloc] = 0;
    clear_req[alloc] = t0;
    clear_end[alloc] = t1;
  endfunction

  // Words a read made in [t0, t1] must and may include.
  function automatic void read_bounds(input int sel, input int alloc, input longint t0,
                                      input longint t1, output longint lo, output longint hi);
    lo = 0;
    hi = 0;
    foreach (log_q[sel][alloc][k]) begin
      upd_t u;
      u = log_q[sel][alloc][k];
      if ((u.t > clear_end[alloc]) && (u.t + BOUND < t0)) lo += u.words;
      if ((u.t + BOUND > clear_req[alloc]) && (u.t <= t1)) hi += u.words;
    end
    if (hi > MAX48) hi = MAX48;
    if (lo > MAX48) lo = MAX48;
  endfunction

  // FRAME RING MODEL
  logic [63:0] ring[4][1024];

  function automatic logic [63:0] rec(input int kind, input int alloc, input int words);
    return {4'(kind), 8'($urandom), 2'd0, 10'(alloc), 6'd0, 17'($urandom), 17'(words)};
  endfunction

  function automatic logic [63:0] random_record();
    int r;
    int kind;
    r = $urandom_range(0, 99);
    kind = (r < 45) ? 2 : (r < 60) ? 4 : (r < 80) ? 3 : (r < 90) ? 7 : 5;
    return rec(kind, $urandom_range(0, USED_ALLOC - 1), $urandom_range(1, 100000));
  endfunction

  function automatic bit is_grant(input logic [63:0] r);
    return (r[63:60] == 4'd2) || (r[63:60] == 4'd4);
  endfunction

  // Ring read port: random grants, data two cycles after the grant.
  int ring_gnt_pct = 70;
  logic [12:0] ring_pipe[3] = '{default: '0};

  always @(negedge clk) begin
    ring_pipe[2] = ring_pipe[1];
    ring_pipe[1] = ring_pipe[0];
    ring_rd_gnt  = ring_rd_en && ($urandom_range(0, 99) < ring_gnt_pct);
    ring_pipe[0] = {ring_rd_en && ring_rd_gnt, ring_rd_slot, ring_rd_index};
    ring_rd_data = ring_pipe[2][12] ? ring[ring_pipe[2][11:10]][ring_pipe[2][9:0]] : 64'($urandom);
  end

  // MAP STREAM DRIVER
  // Beats are presented at the falling edge and counted there when valid and ready are both high,
  // since that beat is then taken at the next rising edge.
  logic [63:0] map_q[$];
  logic [63:0] map_pending[$];  // grant records of the open map
  bit map_random_ready = 1;
  bit map_busy = 0;

  always @(negedge clk) begin
    if (map_valid && map_ready) begin
      logic [63:0] b;
      b = map_data;
      if (is_grant(b)) map_pending.push_back(b);
      if (b[63:60] == 4'd15) begin
        if (!b[59]) begin
          foreach (map_pending[k]) model_add(0, int'(map_pending[k][49:40]), longint'(map_pending[k][16:0]));
        end
        map_pending.delete();
      end
      void'(map_q.pop_front());
    end
    map_valid = (map_q.size() > 0) && ($urandom_range(0, 9) < 8);
    map_data  = (map_q.size() > 0) ? map_q[0] : 64'($urandom);
    map_ready = map_random_ready ? ($urandom_range(0, 9) < 7) : 1'b1;
    map_busy  = (map_q.size() > 0);
  end

  // Queues one map with the given number of grant records; aborted maps end early.
  task automatic queue_map(input int grants, input bit aborted);
    int sent;
    map_q.push_back({4'd1, 28'd0, 32'($urandom)});
    if ($urandom_range(0, 1)) map_q.push_back({4'd7, 8'($urandom), 30'd0, 22'($urandom)});
    sent = 0;
    while (sent < grants) begin
      int n;
      n = $urandom_range(1, 8);
      map_q.push_back(rec(3, 0, 0));
      for (int k = 0; k < n && sent < grants; k++) begin
        map_q.push_back(rec(($urandom_range(0, 4) == 0) ? 4 : 2, $urandom_range(0, USED_ALLOC - 1),
                            $urandom_range(1, 100000)));
        sent++;
      end
      if (aborted && sent >= grants / 2) break;
    end
    map_q.push_back({4'd15, aborted, 11'd0, 16'd0, 32'($urandom)});
  endtask

  // RECEIVED BURST DRIVER
  int rx_pct = 0;

  always @(negedge clk) begin
    rx_valid = ($urandom_range(0, 999) < rx_pct);
    rx_onu   = 8'($urandom);
    rx_tag   = 3'($urandom);
    rx_slot  = 2'($urandom);
    rx_first = 10'($urandom_range(0, 1023 - 31));
    rx_count = ($urandom_range(0, 19) == 0) ? 5'd0 : 5'($urandom_range(1, 31));
    if (rx_valid) begin
      for (int k = 0; k < rx_count; k++) begin
        logic [63:0] r;
        r = ring[rx_slot][rx_first+k];
        if (is_grant(r)) model_add(1, int'(r[49:40]), longint'(r[16:0]));
      end
    end
  end

  // FIRMWARE WINDOW
  // Mirrors pk_csr: the request is held until acknowledged and dropped in the acknowledge cycle.
  task automatic fw(input int op, input int alloc, input int sel, output logic [47:0] data,
                    output longint t0, output longint t1);
    @(negedge clk);
    stat_req   = 1'b1;
    stat_op    = 2'(op);
    stat_index = 10'(alloc);
    stat_sel   = 1'(sel);
    t0         = cyc;
    do @(negedge clk); while (!stat_ack);
    data       = stat_rdata;
    t1         = cyc;
    stat_req   = 1'b0;
    stat_op    = 2'($urandom);
    stat_index = 10'($urandom);
    stat_sel   = 1'($urandom);
  endtask

  task automatic read_exact(input int alloc, input int sel);
    logic [47:0] v;
    longint t0, t1;
    fw(0, alloc, sel, v, t0, t1);
    check_eq(v, model[sel][alloc], $sformatf("counter %0d of allocation %0d", sel, alloc));
  endtask

  task automatic read_bounded(input int alloc, input int sel);
    logic [47:0] v;
    longint t0, t1, lo, hi;
    fw(0, alloc, sel, v, t0, t1);
    read_bounds(sel, alloc, t0, t1, lo, hi);
    check((v >= lo) && (v <= hi), $sformatf(
          "counter %0d of allocation %0d reads %0d outside [%0d, %0d]", sel, alloc, v, lo, hi));
  endtask

  task automatic clear_one(input int alloc);
    logic [47:0] v;
    longint t0, t1;
    fw(1, alloc, 0, v, t0, t1);
    model_clear(alloc, t0, t1 + 8);
  endtask

  task automatic clear_all();
    logic [47:0] v;
    longint t0, t1;
    fw(2, 0, 0, v, t0, t1);
    for (int a = 0; a < NUM_ALLOC; a++) model_clear(a, t0, t1 + NUM_ALLOC + 8);
  endtask

  task automatic quiesce();
    rx_pct = 0;
    wait (map_q.size() == 0);
    repeat (BOUND) @(posedge clk);
  endtask

  task automatic check_all_used();
    for (int a = 0; a < USED_ALLOC; a++) begin
      read_exact(a, 0);
      read_exact(a, 1);
    end
    read_exact(NUM_ALLOC - 1, 0);
    read_exact(NUM_ALLOC - 1, 1);
  endtask

  // WATCHDOG
  initial begin
    #5ms;
    $display("FAIL tb_stat: watchdog expired in phase %s", phase);
    $finish;
  end

  // TESTS
  task automatic test_init();
    int t;
    phase = "reset sweep";
    t = 0;
    while (!stat_init_done) begin
      @(posedge clk);
      t++;
    end
    check(t >= NUM_ALLOC, "the reset sweep covers every entry");
    check(!stat_busy, "no sweep after init");
    read_exact(0, 0);
    read_exact(0, 1);
    read_exact(NUM_ALLOC - 1, 1);
  endtask

  task automatic test_traffic(input int maps);
    phase  = "traffic";
    rx_pct = 20;
    fork
      begin
        for (int m = 0; m < maps; m++) begin
          queue_map($urandom_range(0, 40), ($urandom_range(0, 4) == 0));
          wait (map_q.size() < 20);
        end
      end
      begin
        while (map_q.size() > 0 || rx_pct > 0) begin
          read_bounded($urandom_range(0, USED_ALLOC - 1), $urandom_range(0, 1));
          repeat ($urandom_range(0, 50)) @(posedge clk);
          if (map_q.size() == 0) break;
        end
      end
    join
    quiesce();
    phase = "traffic, exact after quiet";
    check_all_used();
  endtask

  task automatic test_clear_one();
    phase = "clear one allocation";
    clear_one(5);
    read_exact(5, 0);
    read_exact(5, 1);
    read_exact(6, 0);
    read_exact(6, 1);
    check_eq(model[0][5], 0, "model cleared");
  endtask

  // A granted update reaches the op select in the same cycle as a firmware request for the same
  // allocation. The firmware access goes first.
  task automatic test_meeting(input int op);
    logic [47:0] v;
    longint t0, t1;
    longint before_value;
    int alloc;
    phase = (op == 0) ? "update meets read" : "update meets clear";
    alloc = 7;
    map_random_ready = 0;
    before_value = model[0][alloc];
    map_q.push_back({4'd1, 28'd0, 32'd0});
    map_q.push_back(rec(2, alloc, 1234));
    map_q.push_back({4'd15, 1'b0, 11'd0, 16'd0, 32'd0});
    wait (map_q.size() == 0);
    @(negedge clk iff (dut.gnt_valid && (dut.gnt_alloc == 10'(alloc))));
    stat_req   = 1'b1;
    stat_op    = 2'(op);
    stat_index = 10'(alloc);
    stat_sel   = 1'b0;
    t0         = cyc;
    check(dut.gnt_valid, "the update waits at the op select");
    do @(negedge clk); while (!stat_ack);
    v        = stat_rdata;
    t1       = cyc;
    stat_req = 1'b0;
    if (op == 0) begin
      check_eq(v, before_value, "read without the meeting update");
      read_exact(alloc, 0);
    end else begin
      model[0][alloc] = 1234;
      model[1][alloc] = 0;
      clear_req[alloc] = t0;
      clear_end[alloc] = t0;
      read_exact(alloc, 0);
      read_exact(alloc, 1);
    end
    map_random_ready = 1;
  endtask

  // Updates during a clear-all sweep are held, and a read made during the sweep waits for its end.
  task automatic test_clear_all();
    logic [47:0] v;
    longint t0, t1;
    phase = "clear-all with traffic";
    clear_all();
    check(stat_busy, "STAT busy during the sweep");
    rx_pct = 30;
    queue_map(30, 0);
    fw(0, 3, 0, v, t0, t1);
    check_eq(v, 0, "read during the sweep returns 0");
    check(t1 - t0 >= NUM_ALLOC - 40, "read during the sweep waits for its end");
    check(!stat_busy, "sweep over");
    quiesce();
    phase = "clear-all, exact after quiet";
    check_all_used();
    phase = "clear-all meets clear-all";
    clear_all();
    clear_all();
    check_all_used();
  endtask

  task automatic test_full_map();
    phase = "map of 512 grants";
    map_random_ready = 0;
    rx_pct = 30;
    queue_map(512, 0);
    queue_map(512, 0);
    quiesce();
    map_random_ready = 1;
    check_all_used();
  endtask

  task automatic test_reset();
    phase = "reset in traffic";
    rx_pct = 30;
    queue_map(100, 0);
    repeat (300) @(posedge clk);
    @(negedge clk);
    rst = 1'b1;
    map_q.delete();
    map_pending.delete();
    rx_pct = 0;
    repeat (5) @(negedge clk);
    rst = 1'b0;
    for (int a = 0; a < NUM_ALLOC; a++) model_clear(a, cyc, cyc + NUM_ALLOC + 8);
    for (int s = 0; s < 2; s++) for (int a = 0; a < NUM_ALLOC; a++) log_q[s][a].delete();
    test_init();
    check_all_used();
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_stat seed %0d", seed);
    for (int s = 0; s < 4; s++) for (int i = 0; i < 1024; i++) ring[s][i] = random_record();
    for (int a = 0; a < NUM_ALLOC; a++) begin
      model_clear(a, 0, 0);
    end
    repeat (4) @(negedge clk);
    rst = 1'b0;

    test_init();
    test_traffic(60);
    test_clear_one();
    test_meeting(0);
    test_meeting(1);
    test_clear_all();
    test_full_map();
    test_traffic(30);
    test_reset();

    if (errors == 0 && checks > 500) $display("PASS tb_stat (%0d checks)", checks);
    else $display("FAIL tb_stat: %0d errors in %0d checks", errors, checks);
    $finish;
  end

endmodule
