// pk_range with models of the ONU table port, the ONU context and pk_plan.
`timescale 1ns / 1ps
`include "pk_defs.vh"

module tb_range;

  localparam int WATCHDOG = 300000;
  localparam int NONU = `PK_NUM_ONU;

  // CLOCK AND DUT
  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic                   rst = 1'b1;
  logic                   range_init_done;
  logic [`PK_FRAME_W-1:0] tb_frame = '0;
  logic                   tb_cutoff = 1'b0;
  logic                   cfg_swap = 1'b0;
  logic [       NONU-1:0] cfg_onu_changed = '0;
  logic                   onu_rd_en;
  logic [  `PK_ONU_W-1:0] onu_rd_addr;
  logic                   onu_rd_gnt;
  logic                   onu_rd_valid = 1'b0;
  logic [           63:0] onu_rd_data = '0;
  logic                   ctx_op_valid;
  logic                   ctx_op_ready = 1'b0;
  logic [  `PK_ONU_W-1:0] ctx_op_addr;
  logic [   `PK_OP_W-1:0] ctx_op_code;
  logic [           63:0] ctx_op_arg;
  logic                   ctx_op_rvalid = 1'b0;
  logic [           63:0] ctx_op_rdata = '0;
  logic [       NONU-1:0] onu_active;
  logic [       NONU-1:0] grant_en;
  logic                   eqd_valid;
  logic                   eqd_ready = 1'b0;
  logic [  `PK_ONU_W-1:0] eqd_onu;
  logic [  `PK_EQD_W-1:0] eqd_value;
  logic                   map_open = 1'b0;
  logic [  `PK_TAG_W-1:0] map_tag = '0;
  logic                   done_valid = 1'b0;
  logic [  `PK_TAG_W-1:0] done_tag = '0;
  logic                   done_aborted = 1'b0;

  pk_range dut (
      .clk            (clk),
      .rst            (rst),
      .range_init_done(range_init_done),
      .tb_frame       (tb_frame),
      .tb_cutoff      (tb_cutoff),
      .cfg_swap       (cfg_swap),
      .cfg_onu_changed(cfg_onu_changed),
      .onu_rd_en      (onu_rd_en),
      .onu_rd_addr    (onu_rd_addr),
      .onu_rd_gnt     (onu_rd_gnt),
      .onu_rd_valid   (onu_rd_valid),
      .onu_rd_data    (onu_rd_data),
      .ctx_op_valid   (ctx_op_valid),
      .ctx_op_ready   (ctx_op_ready),
      .ctx_op_addr    (ctx_op_addr),
      .ctx_op_code    (ctx_op_code),
      .ctx_op_arg     (ctx_op_arg),
      .ctx_op_rvalid  (ctx_op_rvalid),
      .ctx_op_rdata   (ctx_op_rdata),
      .onu_active     (onu_active),
      .grant_en       (grant_en),
      .eqd_valid      (eqd_valid),
      .eqd_ready      (eqd_ready),
      .eqd_onu        (eqd_onu),
      .eqd_value      (eqd_value),
      .map_open       (map_open),
      .map_tag        (map_tag),
      .done_valid     (done_valid),
      .done_tag       (done_tag),
      .done_aborted   (done_aborted)
  );

  // ONU TABLE PORT AND CONTEXT MODELS
  logic [63:0] tbl[NONU];
  logic [63:0] ocx[NONU];
  logic gnt_allow = 1'b0;
  logic t1_v = 1'b0, t2_v = 1'b0;
  logic [`PK_ONU_W-1:0] t1_a, t2_a;
  int unsigned ops_on[NONU];  // context ops seen per ONU

  assign onu_rd_gnt = onu_rd_en && gnt_allow;

  // REFERENCE MODEL
  logic [2:0] exp_state[NONU];
  logic [21:0] exp_eqd[NONU];
  bit exp_active[NONU];
  bit pending[NONU];
  logic [21:0] exp_val[NONU];
  int sent_in[NONU];  // tag of the map that carries the ONU's update, -1 when none
  int exp_q[$];
  int map_list[$];  // ONUs pulled into the open map, in pull order

  int unsigned cyc = 0;
  int unsigned n_pulled = 0, n_served = 0, n_requeued = 0, n_grant_checks = 0, n_resent = 0;

  task automatic fail(string msg);
    $display("FAIL range: %s at cycle %0d", msg, cyc);
    $fatal(1);
  endtask

  function automatic void drop_from_queue(int o);
    foreach (exp_q[k]) begin
      if (exp_q[k] == o) begin
        exp_q.delete(k);
        break;
      end
    end
  endfunction

  // the ONU modes of the specification, applied to a changed ONU at the swap
  function automatic void model_swap(int o, logic [63:0] e);
    exp_active[o] = 0;
    sent_in[o] = -1;
    case (e[33:32])
      2'd2: begin
        exp_state[o] = `PK_OST_EQD_PEND;
        exp_eqd[o]   = e[21:0];
        exp_val[o]   = e[21:0];
        if (!pending[o]) exp_q.push_back(o);
        pending[o] = 1;
      end
      2'd1: begin
        exp_state[o] = `PK_OST_UNRANGED;
        if (pending[o]) drop_from_queue(o);
        pending[o] = 0;
      end
      default: begin
        exp_state[o] = `PK_OST_OFF;
        if (pending[o]) drop_from_queue(o);
        pending[o] = 0;
      end
    endcase
  endfunction

  // PLAN MODEL STATE
  bit pull_on = 0;
  int unsigned pull_count = 0;
  int unsigned cur_tag = 0;
  bit cut_req = 0;
  logic [NONU-1:0] active_at_cut;
  bit check_grant = 0;

  // PER-CYCLE MODEL
  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (cyc > WATCHDOG) fail("watchdog");

    // table port: data three cycles after the granted cycle
    t1_v <= onu_rd_en && onu_rd_gnt;
    t1_a <= onu_rd_addr;
    t2_v <= t1_v;
    t2_a <= t1_a;
    onu_rd_valid <= t2_v;
    onu_rd_data <= t2_v ? tbl[t2_a] : {$urandom, $urandom};
    gnt_allow <= $urandom_range(0, 1);

    if (!rst) begin
      // context ops
      if (ctx_op_valid && ctx_op_ready) begin
        case (ctx_op_code)
          `PK_OP_WRITE: ocx[ctx_op_addr] = ctx_op_arg;
          `PK_OP_SET_STATE: ocx[ctx_op_addr][26:24] = ctx_op_arg[2:0];
          `PK_OP_SET_EQD: ocx[ctx_op_addr][21:0] = ctx_op_arg[21:0];
          default: fail($sformatf("unexpected context op %0d", ctx_op_code));
        endcase
        ops_on[ctx_op_addr]++;
      end

      // EqD updates pulled into the map
      if (eqd_valid && eqd_ready) begin
        if (!pull_on) fail("update pulled outside a map");
        if (exp_q.size() == 0) fail($sformatf("update for ONU %0d with nothing queued", eqd_onu));
        if (eqd_onu != exp_q[0] || eqd_value != exp_val[eqd_onu])
          fail($sformatf(
               "update ONU %0d value %0d, expected ONU %0d value %0d",
               eqd_onu,
               eqd_value,
               exp_q[0],
               exp_val[exp_q[0]]
               ));
        void'(exp_q.pop_front());
        pending[eqd_onu] = 0;
        sent_in[eqd_onu] = cur_tag;
        map_list.push_back(eqd_onu);
        pull_count++;
        n_pulled++;
      end

      // grant enables follow onu_active sampled at the cutoff
      if (check_grant) begin
        check_grant = 0;
        if (grant_en !== active_at_cut) fail("grant_en differs from onu_active at the cutoff");
        n_grant_checks++;
      end
      if (tb_cutoff) begin
        active_at_cut = onu_active;
        check_grant   = 1;
      end
    end

    ctx_op_ready <= ($urandom_range(0, 9) < 7);
    eqd_ready <= pull_on && (pull_count < 8) && ($urandom_range(0, 3) != 0);
    if (pull_on && pull_count >= 8) eqd_ready <= 1'b0;

    tb_cutoff <= 1'b0;
    if (cut_req) begin
      cut_req = 0;
      tb_cutoff <= 1'b1;
    end
  end

  // SEQUENCE HELPERS
  task automatic swap(logic [NONU-1:0] changed, int mode_pick);
    // new table entries for the changed ONUs, swapped in at one cycle
    @(posedge clk);
    for (int o = 0; o < NONU; o++) begin
      if (changed[o]) begin
        logic [63:0] e;
        e = {$urandom, $urandom};
        e[35:34] = 2'b00;
        e[63:61] = 3'b000;
        e[21:0] = 22'($urandom_range(0, 1600000));
        case (mode_pick)
          0: e[33:32] = ($urandom_range(0, 3) == 0) ? 2'($urandom_range(0, 1)) : 2'd2;
          1: e[33:32] = 2'd2;
          2: e[33:32] = 2'd0;
          default: e[33:32] = 2'($urandom_range(0, 3));
        endcase
        tbl[o] = e;
        model_swap(o, e);
      end
    end
    cfg_swap <= 1'b1;
    cfg_onu_changed <= changed;
    @(posedge clk);
    cfg_swap <= 1'b0;
    cfg_onu_changed <= '0;
  endtask

  task automatic settle(int cycles);
    repeat (cycles) @(posedge clk);
    while (ctx_op_valid) @(posedge clk);
    repeat (4) @(posedge clk);
  endtask

  task automatic check_state(string when);
    for (int o = 0; o < NONU; o++) begin
      if (onu_active[o] !== exp_active[o])
        fail($sformatf("%s: ONU %0d active %0d, expected %0d", when, o, onu_active[o], exp_active[o]
             ));
      if (ocx[o][26:24] !== exp_state[o])
        fail($sformatf("%s: ONU %0d state %0d, expected %0d", when, o, ocx[o][26:24], exp_state[o]
             ));
      if ((exp_state[o] == `PK_OST_EQD_PEND || exp_state[o] == `PK_OST_SERVICE) &&
          ocx[o][21:0] !== exp_eqd[o])
        fail($sformatf("%s: ONU %0d EqD %0d, expected %0d", when, o, ocx[o][21:0], exp_eqd[o]));
    end
  endtask

  task automatic cutoff();
    cut_req = 1;
    repeat (3) @(posedge clk);
  endtask

  // One map: open, pull for a while, then its done after a delay
  task automatic one_map(bit aborted, int unsigned delay, int swap_sent);
    int unsigned t0;
    logic [NONU-1:0] ch;
    @(posedge clk);
    map_open <= 1'b1;
    map_tag  <= 3'(cur_tag);
    @(posedge clk);
    map_open <= 1'b0;
    pull_on = 1;
    pull_count = 0;
    map_list.delete();
    t0 = cyc;
    while (pull_count < 8 && cyc - t0 < 60) @(posedge clk);
    pull_on = 0;
    @(posedge clk);
    if (pull_count < 8 && exp_q.size() != 0) fail("queued update not offered to the map");
    // 1: the carried ONU gets a new preset, 2: it is turned off
    if (swap_sent != 0) begin
      ch = '0;
      for (int o = 0; o < NONU; o++) begin
        if (sent_in[o] == int'(cur_tag)) begin
          ch[o] = 1'b1;
          break;
        end
      end
      if (ch == '0) fail("no update in the map to change");
      swap(ch, swap_sent);
      n_resent++;
      settle(600);
    end
    repeat (delay) @(posedge clk);
    cutoff();
    done_valid <= 1'b1;
    done_tag <= 3'(cur_tag);
    done_aborted <= aborted;
    // requeued in the order the map carried them
    foreach (map_list[k]) begin
      int o;
      o = map_list[k];
      if (sent_in[o] == int'(cur_tag)) begin
        sent_in[o] = -1;
        if (!pending[o]) begin
          if (aborted) begin
            exp_q.push_back(o);
            pending[o] = 1;
            n_requeued++;
          end else begin
            exp_active[o] = 1;
            exp_state[o]  = `PK_OST_SERVICE;
            n_served++;
          end
        end
      end
    end
    @(posedge clk);
    done_valid <= 1'b0;
    cur_tag = (cur_tag + 1) % 8;
    settle(40);
  endtask

  initial begin
    int unsigned seed;
    int a, b, c, d, e5;
    logic [NONU-1:0] ch;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int o = 0; o < NONU; o++) begin
      tbl[o] = '0;
      ocx[o] = '0;
      exp_state[o] = `PK_OST_OFF;
      exp_eqd[o] = '0;
      exp_active[o] = 0;
      pending[o] = 0;
      sent_in[o] = -1;
      ops_on[o] = 0;
    end

    repeat (5) @(posedge clk);
    rst <= 1'b0;
    repeat (5) @(posedge clk);
    if (!range_init_done) fail("range_init_done low after reset");
    if (onu_active !== '0 || grant_en !== '0) fail("ONUs active after reset");
    cutoff();

    // first swap: a mix of modes, mostly preset
    ch = '0;
    for (int k = 0; k < 48; k++) ch[$urandom_range(0, NONU-1)] = 1'b1;
    swap(ch, 0);
    settle(1500);
    check_state("after the first swap");
    if (onu_active !== '0) fail("ONU active before its update was delivered");

    // maps: delivered, aborted and requeued, cutoffs between
    for (int m = 0; m < 10; m++) begin
      one_map((m == 1) || ($urandom_range(0, 3) == 0), $urandom_range(10, 200), 0);
      check_state($sformatf("after map %0d", m));
      cutoff();
    end

    // pick ONUs for the second swap from the present state
    a = -1;  // in service, unchanged, EqD changed by another client
    b = -1;  // in service, new preset
    c = -1;  // queued, new preset
    d = -1;  // queued, turned off
    for (int o = 0; o < NONU; o++) begin
      if (exp_active[o] && a < 0) a = o;
      else if (exp_active[o] && b < 0) b = o;
    end
    if (a < 0 || b < 0) fail("too few ONUs in service for the second swap");

    // more preset ONUs so that the queue is long again
    ch = '0;
    for (int k = 0; k < 30; k++) begin
      e5 = $urandom_range(0, NONU - 1);
      if (e5 != a && e5 != b && !exp_active[e5]) ch[e5] = 1'b1;
    end
    swap(ch, 1);
    settle(1500);
    foreach (exp_q[k]) begin
      if (k >= 2 && c < 0) c = exp_q[k];
      else if (k >= 2 && d < 0 && exp_q[k] != c) d = exp_q[k];
    end
    if (c < 0 || d < 0) fail("queue too short for the second swap");

    ocx[a][21:0] = exp_eqd[a] ^ 22'h15555;
    exp_eqd[a] = ocx[a][21:0];
    ops_on[a] = 0;

    ch = '0;
    ch[b] = 1'b1;
    ch[c] = 1'b1;
    swap(ch, 1);
    ch = '0;
    ch[d] = 1'b1;
    swap(ch, 2);
    settle(1500);
    check_state("after the second swap");
    if (onu_active[b]) fail("re-preset ONU still in service");

    // an update out in a map, then its ONU given a new preset before the done
    for (int m = 0; m < 12; m++) begin
      one_map(($urandom_range(0, 4) == 0), $urandom_range(10, 100), (m < 2) ? m + 1 : 0);
      check_state($sformatf("after map %0d of the second round", m));
      cutoff();
    end
    while (exp_q.size() != 0) begin
      one_map(0, 20, 0);
      cutoff();
    end
    settle(100);
    check_state("at the end");

    if (!onu_active[a] || ops_on[a] != 0) fail("unchanged ONU touched by the second swap");
    if (!onu_active[b] || !onu_active[c]) fail("re-preset ONUs not back in service");
    if (onu_active[d] || exp_state[d] != `PK_OST_OFF) fail("ONU turned off still in service");
    if (n_requeued == 0 || n_resent != 2 || n_served < 20 || n_grant_checks < 20)
      fail($sformatf(
           "too little coverage: served %0d requeued %0d grant checks %0d",
           n_served,
           n_requeued,
           n_grant_checks
           ));
    $display("range: updates pulled %0d, served %0d, requeued %0d, grant checks %0d", n_pulled,
             n_served, n_requeued, n_grant_checks);
    $display("PASS range");
    $finish;
  end

endmodule
