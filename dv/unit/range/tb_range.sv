// pk_range with models of the ONU table port, the ONU context and pk_plan.
`timescale 1ns / 1ps
`include "pk_defs.vh"

module tb_range;

  localparam int WATCHDOG = 600000;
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
  logic                   range_swap_busy;
  logic                   eqd_valid;
  logic                   eqd_ready = 1'b0;
  logic [  `PK_ONU_W-1:0] eqd_onu;
  logic [  `PK_EQD_W-1:0] eqd_value;
  logic                   map_open = 1'b0;
  logic [  `PK_TAG_W-1:0] map_tag = '0;
  logic                   done_valid = 1'b0;
  logic [  `PK_TAG_W-1:0] done_tag = '0;
  logic                   done_aborted = 1'b0;
  logic                   tb_slip = 1'b0;
  logic [  `PK_TAG_W-1:0] tb_l0_tag = '0;
  logic [ `PK_WORD_W-1:0] tb_l0_word = '0;
  logic [  `PK_EQD_W-1:0] cfg_eqd_max = 22'd1600000;
  logic [           15:0] cfg_resp_time = '0;
  logic [ `PK_WORD_W-1:0] cfg_qw_allow = '0;
  logic [           15:0] cfg_disc_period = '0;
  logic [ `PK_WORD_W-1:0] cfg_disc_spread = '0;
  logic [            3:0] cfg_range_retry = 4'd3;
  logic [  `PK_PRF_W-1:0] cfg_prof0 = 64'h0000_0828_5020_4020;
  logic                   disc_now = 1'b0;
  logic                   disc_log_pop = 1'b0;
  logic [           21:0] disc_log_data;
  logic                   disc_log_valid;
  logic [            5:0] disc_log_level;
  logic                   ev_disc_ovf;
  logic                   ev_ranged;
  logic                   ev_range_fail;
  logic [  `PK_ONU_W-1:0] range_fail_onu;
  logic                   phy_meas_valid = 1'b0;
  logic [ `PK_WORD_W-1:0] phy_meas_word = '0;
  logic [            4:0] phy_meas_bit = '0;
  logic                   qw_valid;
  logic                   qw_ready = 1'b1;
  logic [ `PK_WORD_W-1:0] qw_start;
  logic [`PK_GRANT_W-1:0] qw_words;
  logic                   qw_last;
  logic [`PK_QWI_W-1:0] qw_info;
  logic                   mon_suspend_valid = 1'b0;
  logic [  `PK_ONU_W-1:0] mon_suspend_onu = '0;
  logic                   mon_eqd_valid = 1'b0;
  logic                   mon_eqd_ready;
  logic [  `PK_ONU_W-1:0] mon_eqd_onu = '0;
  logic [  `PK_EQD_W-1:0] mon_eqd_value = '0;
  logic                   eqd_done_valid;
  logic [  `PK_ONU_W-1:0] eqd_done_onu;

  pk_range dut (
      .clk            (clk),
      .rst            (rst),
      .range_init_done(range_init_done),
      .tb_frame       (tb_frame),
      .tb_cutoff      (tb_cutoff),
      .tb_slip        (tb_slip),
      .tb_l0_tag      (tb_l0_tag),
      .tb_l0_word     (tb_l0_word),
      .cfg_swap       (cfg_swap),
      .cfg_onu_changed(cfg_onu_changed),
      .cfg_eqd_max    (cfg_eqd_max),
      .cfg_resp_time  (cfg_resp_time),
      .cfg_qw_allow   (cfg_qw_allow),
      .cfg_disc_period(cfg_disc_period),
      .cfg_disc_spread(cfg_disc_spread),
      .cfg_range_retry(cfg_range_retry),
      .cfg_prof0      (cfg_prof0),
      .disc_now       (disc_now),
      .disc_log_pop   (disc_log_pop),
      .disc_log_data  (disc_log_data),
      .disc_log_valid (disc_log_valid),
      .disc_log_level (disc_log_level),
      .ev_disc_ovf    (ev_disc_ovf),
      .ev_ranged      (ev_ranged),
      .ev_range_fail  (ev_range_fail),
      .range_fail_onu (range_fail_onu),
      .phy_meas_valid (phy_meas_valid),
      .phy_meas_word  (phy_meas_word),
      .phy_meas_bit   (phy_meas_bit),
      .qw_valid       (qw_valid),
      .qw_ready       (qw_ready),
      .qw_start       (qw_start),
      .qw_words       (qw_words),
      .qw_last        (qw_last),
      .qw_info        (qw_info),
      .mon_suspend_valid(mon_suspend_valid),
      .mon_suspend_onu(mon_suspend_onu),
      .mon_eqd_valid  (mon_eqd_valid),
      .mon_eqd_ready  (mon_eqd_ready),
      .mon_eqd_onu    (mon_eqd_onu),
      .mon_eqd_value  (mon_eqd_value),
      .eqd_done_valid (eqd_done_valid),
      .eqd_done_onu   (eqd_done_onu),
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
      .range_swap_busy(range_swap_busy),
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

  // SWAP IN PROGRESS
  // range_swap_busy is high in the cycle after cfg_swap and while a changed
  // ONU of a swap has had no table read answered since. The checks run at
  // the falling edge, after the registers of the rising edge have settled.
  logic [`PK_ONU_W-1:0] t3_a;
  logic [NONU-1:0] swap_pend = '0;
  logic busy_exp = 1'b0;
  int busy_high = 0;  // cycles with range_swap_busy high
  int busy_runs = 0;  // rises of range_swap_busy

  always @(posedge clk) begin
    logic [NONU-1:0] p;
    if (rst) begin
      swap_pend <= '0;
      busy_exp  <= 1'b0;
    end else begin
      p = swap_pend;
      busy_exp <= cfg_swap || (|swap_pend);
      if (onu_rd_valid) p[t3_a] = 1'b0;
      if (cfg_swap) p = p | cfg_onu_changed;
      swap_pend <= p;
    end
  end

  always @(negedge clk) begin
    if (!rst) begin
      if (range_swap_busy !== busy_exp)
        fail($sformatf("range_swap_busy is %b, expected %b", range_swap_busy, busy_exp));
      busy_high <= busy_high + range_swap_busy;
    end
  end

  always @(posedge range_swap_busy) busy_runs++;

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
  bit pull_direct = 0;  // eqd_ready driven by the sequence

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
    t3_a <= t2_a;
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
    if (!pull_direct) begin
      eqd_ready <= pull_on && (pull_count < 8) && ($urandom_range(0, 3) != 0);
      if (pull_on && pull_count >= 8) eqd_ready <= 1'b0;
    end

    tb_cutoff <= 1'b0;
    if (cut_req) begin
      cut_req = 0;
      tb_cutoff <= 1'b1;
    end
  end

  // SEQUENCE HELPERS
  task automatic pulse_swap(logic [NONU-1:0] changed);
    cfg_swap <= 1'b1;
    cfg_onu_changed <= changed;
    @(posedge clk);
    cfg_swap <= 1'b0;
    cfg_onu_changed <= '0;
  endtask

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
    pulse_swap(changed);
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

  task automatic open_map();
    @(posedge clk);
    map_open <= 1'b1;
    map_tag  <= 3'(cur_tag);
    @(posedge clk);
    map_open <= 1'b0;
    pull_on = 1;
    pull_count = 0;
    map_list.delete();
  endtask

  // One map: open, pull for a while, then its done after a delay
  task automatic one_map(bit aborted, int unsigned delay, int swap_sent);
    int unsigned t0;
    logic [NONU-1:0] ch;
    open_map();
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
    close_map(aborted, delay);
  endtask

  // The done after a delay, then the frame of the map begins
  task automatic close_map(bit aborted, int unsigned delay);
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
    // the map's frame begins
    tb_frame <= 32'(cur_tag);
    cur_tag = (cur_tag + 1) % 8;
    settle(40);
  endtask

  // WINDOW PHASE
  // Time runs STEP words a cycle, so a frame is 2,000 cycles and the cutoff
  // falls at word CUT_WORD of each frame.
  localparam int STEP = 50;
  localparam int FRAMEW = 100000;
  localparam int CUT_WORD = 75000;
  localparam int DONE_WORD = 90000;
  localparam int G0 = 32, P0 = 64, D0 = 32, BLEN = G0 + P0 + D0 + 8;

  typedef struct {
    longint bits;  // arrival in bits from word 0 of frame 0
  } arr_t;

  typedef struct {
    int kind;  // 0 none, 2 ranging, 3 discovery
    int onu;
    longint t;  // frame T
    int w;
    int len;
    bit two;
    longint g_abs;  // grant word from word 0 of frame T
    longint result_abs;  // word from frame 0 by which the result is taken
    bit ok;
    bit final_fail;
    int eqd;
  } win_t;

  bit tb_run = 0;
  longint abs_now = 0;
  arr_t arrivals[$];
  int delay_left = 0;
  win_t win;
  bit win_out = 0;
  bit p2_next = 0;
  int last_onu = 255;
  bit disc_pend = 0;
  bit retry_pend = 0;
  int attempts = 0;
  bit model_wait[NONU];
  bit model_mode1[NONU];
  int e_req[NONU];
  int behav[NONU][$];  // per attempt: 0 answer, 1 silent, 2 two answers
  bit rng_in_q[NONU];
  int abort_tag = -1;  // frame whose map is aborted
  int exp_ranged[$], exp_fail[$];
  int exp_done_onu[$];
  longint exp_done_t[$];
  int got_log[$];
  longint logged_bits[$];
  int n_windows = 0, n_ok = 0, n_failed = 0, n_ovf = 0, n_two = 0, n_done = 0, n_cancel = 0;
  int exp_ovf = 0;
  int n_straddle = 0;
  int n_disc = 0;
  int disc_answers = 40;
  int period_cnt = 0;
  bit slip_next = 0;
  int slip_early = 0;  // cycles from the cutoff to a slip before the decision
  int n_slip_early = 0;
  bit swap_next = 0;
  bit enter_m[NONU];  // enters service when its update is delivered

  // time base and PHY
  always @(posedge clk) begin
    if (tb_run) begin
      longint nxt;
      nxt = abs_now + STEP;
      if ((abs_now % FRAMEW) < CUT_WORD && (nxt % FRAMEW) >= CUT_WORD) cut_req = 1;
      abs_now = nxt;
      tb_frame   <= 32'(nxt / FRAMEW);
      tb_l0_tag  <= 3'((nxt / FRAMEW) % 8);
      tb_l0_word <= 17'(nxt % FRAMEW);
      phy_meas_valid <= 1'b0;
      if (delay_left > 0) delay_left--;
      else if (arrivals.size() != 0 && nxt > arrivals[0].bits / 32) begin
        phy_meas_valid <= 1'b1;
        phy_meas_word  <= 17'((arrivals[0].bits / 32) % FRAMEW);
        phy_meas_bit   <= 5'(arrivals[0].bits % 32);
        void'(arrivals.pop_front());
        delay_left = $urandom_range(0, 6);
      end
    end
  end

  // events
  always @(posedge clk) begin
    if (tb_run) begin
      if (ev_ranged) begin
        if (exp_ranged.size() == 0) fail("unexpected ranging success");
        void'(exp_ranged.pop_front());
        n_ok++;
      end
      if (ev_range_fail) begin
        if (exp_fail.size() == 0 || exp_fail[0] != range_fail_onu)
          fail($sformatf("unexpected ranging failure of ONU %0d", range_fail_onu));
        void'(exp_fail.pop_front());
        n_failed++;
      end
      if (ev_disc_ovf) n_ovf++;
      if (eqd_done_valid) begin
        int k;
        k = -1;
        foreach (exp_done_onu[j]) if (exp_done_onu[j] == eqd_done_onu && k < 0) k = j;
        if (k < 0) fail($sformatf("update done for ONU %0d not expected", eqd_done_onu));
        if (3'(tb_frame) != 3'(exp_done_t[k]))
          fail($sformatf("update done for ONU %0d in frame tag %0d, expected %0d", eqd_done_onu,
                         3'(tb_frame), 3'(exp_done_t[k])));
        exp_done_onu.delete(k);
        exp_done_t.delete(k);
        n_done++;
      end
    end
  end

  function automatic void win_geometry(int kind, output int w, output int len, output bit two,
                                       output bit fits);
    int ew = (int'(cfg_eqd_max) + 31) / 32;
    len = ew + int'(cfg_resp_time) + BLEN + ((kind == 3) ? int'(cfg_disc_spread) : 0);
    fits = 1;
    two = 0;
    w = 0;
    if (len <= int'(cfg_qw_allow) && len <= FRAMEW) begin
      w = FRAMEW - len;
    end else if (len <= 2 * int'(cfg_qw_allow) && len <= FRAMEW) begin
      w = FRAMEW - int'(cfg_qw_allow);
      two = 1;
      // a grant across the frame end moves to word 0 of the next frame
      if (w + ew < FRAMEW && w + ew + BLEN > FRAMEW) begin
        w = FRAMEW - ew;
        fits = (len - ew <= int'(cfg_qw_allow));
        n_straddle++;
      end
    end else begin
      fits = 0;
    end
  endfunction

  // one answer: delimiter at 32 x (D_r + RESP_TIME + r) - E_req bits
  function automatic longint answer_bits(win_t x, int e, int r);
    longint d_r = x.t * FRAMEW + x.g_abs + G0 + P0;
    return 32 * (d_r + longint'(cfg_resp_time) + r) - e;
  endfunction

  function automatic void add_arrival(longint bits);
    arr_t a;
    int k;
    a.bits = bits;
    k = 0;
    while (k < arrivals.size() && arrivals[k].bits <= bits) k++;
    arrivals.insert(k, a);
  endfunction

  // ranging result per the specification, from the measurement
  function automatic void judge(ref win_t x, input int n, input longint bits);
    longint d_r = x.t * FRAMEW + x.g_abs + G0 + P0;
    longint e = 32 * (d_r + longint'(cfg_resp_time)) - bits;
    int limit = (cfg_range_retry == 0) ? 1 : int'(cfg_range_retry);
    x.ok = (n == 1) && e >= 0 && e <= longint'(cfg_eqd_max);
    x.eqd = int'(e);
    x.final_fail = !x.ok && (attempts + 1 >= limit);
  endfunction

  task automatic model_decide(longint n);
    int kind = 0;
    int onu = 0;
    int w, len;
    bit two, fits;
    longint cut_abs = n * FRAMEW + CUT_WORD;
    win_t x;
    if (win_out && cut_abs < win.result_abs + 2000) return;
    if (retry_pend) begin
      kind = 2;
      onu  = win.onu;
    end else begin
      for (int k = 1; k <= NONU; k++) begin
        int o = (last_onu + k) % NONU;
        if (model_wait[o]) begin
          kind = 2;
          onu  = o;
          break;
        end
      end
    end
    if (kind == 0 && disc_pend) kind = 3;
    if (kind == 0) return;
    win_geometry(kind, w, len, two, fits);
    if (!fits) return;
    if (kind == 3) disc_pend = 0;
    if (kind == 2) last_onu = onu;
    x.kind = kind;
    x.onu = (kind == 2) ? onu : 0;
    x.t = n + 2;
    x.w = w;
    x.len = len;
    x.two = two;
    x.g_abs = w + (int'(cfg_eqd_max) + 31) / 32;
    x.result_abs = (n + 2) * FRAMEW + w + len - 1 + 520 * STEP;
    x.ok = 0;
    x.final_fail = 0;
    win = x;
    win_out = 1;
    p2_next = two;
    n_windows++;
    if (two) n_two++;
  endtask

  // answers of the ONUs to the window just decided
  task automatic model_answer();
    if (win.kind == 2) begin
      int b = 0;
      longint bits;
      if (behav[win.onu].size() != 0) b = behav[win.onu].pop_front();
      bits = answer_bits(win, e_req[win.onu], 0);
      if (b == 0) add_arrival(bits);
      if (b == 2) begin
        add_arrival(bits);
        add_arrival(bits + 32 * 200);
      end
      judge(win, (b == 0) ? 1 : ((b == 1) ? 0 : 2), bits);
      if (win.ok) begin
        exp_ranged.push_back(win.onu);
        retry_pend = 0;
        attempts = 0;
      end else if (win.final_fail) begin
        exp_fail.push_back(win.onu);
        retry_pend = 0;
        attempts = 0;
      end else begin
        retry_pend = 1;
        attempts++;
      end
    end else begin
      logged_bits.delete();
      n_disc++;
      for (int k = 0; k < disc_answers; k++) begin
        longint bits = answer_bits(win, $urandom_range(0, int'(cfg_eqd_max)),
                                   $urandom_range(0, int'(cfg_disc_spread)));
        add_arrival(bits);
        logged_bits.push_back(bits);
      end
      logged_bits.sort();
      if (disc_answers > 32) exp_ovf += disc_answers - 32;
    end
  endtask

  // effect of a ranging result on the ONU, the update queue and the context
  task automatic model_result();
    int o = win.onu;
    if (win.kind != 2) return;
    if (win.ok) begin
      int k;
      model_wait[o] = 0;
      exp_state[o] = `PK_OST_EQD_PEND;
      exp_eqd[o] = win.eqd;
      exp_val[o] = win.eqd;
      if (pending[o]) drop_from_queue(o);
      k = 0;
      while (k < exp_q.size() && rng_in_q[exp_q[k]]) k++;
      exp_q.insert(k, o);
      pending[o] = 1;
      rng_in_q[o] = 1;
      enter_m[o] = 1;
    end else if (win.final_fail) begin
      model_wait[o] = 0;
      exp_state[o]  = `PK_OST_FAILED;
    end
  endtask

  // the run side of one cutoff: the window list, the map and its done
  task automatic plan_side(longint n);
    int t0;
    bit p2;
    longint t = n + 2;
    bit abort = (abort_tag == int'(t));
    p2 = p2_next && win_out;
    p2_next = 0;
    if (!p2) model_decide(n);

    // a slip before the decision is taken cancels the window of this cutoff
    if (slip_early != 0 && !p2 && win_out && win.t == t) begin
      repeat (slip_early - 1) @(posedge clk);
      tb_slip <= 1'b1;
      @(posedge clk);
      tb_slip <= 1'b0;
      slip_early = 0;
      win_out = 0;
      p2_next = 0;
      n_cancel++;
      n_slip_early++;
    end

    t0 = cyc;
    while (!qw_valid) begin
      @(posedge clk);
      if (cyc - t0 > 40) fail("no window list after the cutoff");
    end
    if (!qw_last) fail("window list of more than one beat");
    if (qw_words != 0)
      $display("cutoff %0d: part %0d+%0d info %h, model kind %0d ONU %0d", n, qw_start, qw_words,
               qw_info, win.kind, win.onu);
    if (p2) begin
      if (qw_start != 0 || qw_words != 17'(win.len - (FRAMEW - win.w)) || qw_info[29] ||
          !qw_info[28] || qw_info[27] != (win.g_abs >= FRAMEW))
        fail($sformatf("second part %0d+%0d info %h", qw_start, qw_words, qw_info));
    end else if (win_out && win.t == t) begin
      bit g2 = win.g_abs >= FRAMEW;
      int gw = g2 ? int'(win.g_abs) - FRAMEW : int'(win.g_abs);
      if (qw_start != 17'(win.w) || qw_words != 17'(win.two ? FRAMEW - win.w : win.len))
        fail($sformatf("window %0d+%0d, expected %0d+%0d", qw_start, qw_words, win.w,
                       win.two ? FRAMEW - win.w : win.len));
      if (qw_info[39:38] != 2'(win.kind) || qw_info[37:30] != 8'(win.onu) || !qw_info[29] ||
          qw_info[28] != !win.two || qw_info[27] != !g2 || qw_info[26:10] != 17'(gw) ||
          qw_info[9:0] != 10'(BLEN))
        fail($sformatf("window info %h for kind %0d ONU %0d", qw_info, win.kind, win.onu));
      if (!abort) model_answer();
      // a slip right after the decision cancels the window
      if (slip_next) begin
        slip_next = 0;
        tb_slip <= 1'b1;
        @(posedge clk);
        tb_slip  <= 1'b0;
        win_out  = 0;
        p2_next  = 0;
        retry_pend = (attempts != 0);
        if (win.ok || win.final_fail) begin
          if (win.ok) void'(exp_ranged.pop_back());
          else void'(exp_fail.pop_back());
        end
        n_cancel++;
      end
      // a swap that gives the ONU a preset cancels its window
      if (swap_next) begin
        logic [63:0] ent;
        swap_next = 0;
        ent = '0;
        ent[33:32] = 2'd2;
        ent[21:0] = 22'd777;
        tbl[win.onu] = ent;
        model_swap(win.onu, ent);
        model_wait[win.onu] = 0;
        enter_m[win.onu] = 1;
        cfg_swap <= 1'b1;
        cfg_onu_changed <= '0;
        cfg_onu_changed[win.onu] <= 1'b1;
        @(posedge clk);
        cfg_swap <= 1'b0;
        cfg_onu_changed <= '0;
        // the table read of the changed ONU comes after a scan
        repeat (350) @(posedge clk);
        win_out = 0;
        p2_next = 0;
        retry_pend = 0;
        attempts = 0;
        if (win.ok) void'(exp_ranged.pop_back());
        n_cancel++;
      end
    end else begin
      if (qw_words != 0) fail($sformatf("window %0d+%0d not expected", qw_start, qw_words));
    end
    @(posedge clk);

    // the map of frame T
    map_open <= 1'b1;
    map_tag  <= 3'(t);
    @(posedge clk);
    map_open <= 1'b0;
    pull_on = 1;
    pull_count = 0;
    map_list.delete();
    repeat (40) @(posedge clk);
    pull_on = 0;
    @(posedge clk);
    if (pull_count < 8 && exp_q.size() != 0) fail("queued update not offered to the map");

    // done near the end of frame N
    while ((abs_now % FRAMEW) < DONE_WORD) @(posedge clk);
    done_valid <= 1'b1;
    done_tag <= 3'(t);
    done_aborted <= abort;
    if (abort && win_out && (win.t == t || (win.two && win.t + 1 == t))) begin
      win_out = 0;
      p2_next = 0;
      n_cancel++;
    end
    foreach (map_list[k]) begin
      int o = map_list[k];
      if (sent_in[o] == int'(t % 8)) begin
        sent_in[o] = -1;
        if (!pending[o]) begin
          if (abort) begin
            int j = 0;
            if (rng_in_q[o]) while (j < exp_q.size() && rng_in_q[exp_q[j]]) j++;
            else j = exp_q.size();
            exp_q.insert(j, o);
            pending[o] = 1;
          end else begin
            if (enter_m[o]) begin
              exp_active[o] = 1;
              exp_state[o] = `PK_OST_SERVICE;
              enter_m[o] = 0;
            end
            rng_in_q[o] = 0;
            exp_done_onu.push_back(o);
            exp_done_t.push_back(t);
          end
        end
      end
    end
    @(posedge clk);
    done_valid <= 1'b0;
  endtask

  task automatic run_frames(int count);
    repeat (count) begin
      longint n;
      @(posedge clk iff tb_cutoff);
      n = longint'(tb_frame);
      cur_tag = (n + 2) % 8;
      // periodic discovery counts cutoffs
      if (cfg_disc_period != 0) begin
        if (period_cnt + 1 >= int'(cfg_disc_period)) begin
          period_cnt = 0;
          disc_pend  = 1;
        end else begin
          period_cnt++;
        end
      end
      if (win_out && win.result_abs + 2000 < abs_now) begin
        model_result();
        win_out = 0;
      end
      plan_side(n);
    end
  endtask

  task automatic swap_range(int o, int e);
    logic [NONU-1:0] ch;
    logic [63:0] ent;
    ch = '0;
    ch[o] = 1'b1;
    ent = '0;
    ent[33:32] = 2'd1;
    tbl[o] = ent;
    model_swap(o, ent);
    model_wait[o] = 1;
    model_mode1[o] = 1;
    e_req[o] = e;
    @(posedge clk);
    pulse_swap(ch);
    repeat (20) @(posedge clk);
  endtask

  function automatic void clear_model();
    for (int o = 0; o < NONU; o++) begin
      tbl[o] = '0;
      ocx[o] = '0;
      exp_state[o] = `PK_OST_OFF;
      exp_eqd[o] = '0;
      exp_active[o] = 0;
      pending[o] = 0;
      sent_in[o] = -1;
      ops_on[o] = 0;
      model_wait[o] = 0;
      model_mode1[o] = 0;
      rng_in_q[o] = 0;
      enter_m[o] = 0;
    end
    exp_q.delete();
  endfunction

  task automatic restart();
    rst <= 1'b1;
    repeat (5) @(posedge clk);
    rst <= 1'b0;
    clear_model();
    repeat (5) @(posedge clk);
  endtask

  // REPLACED UPDATES
  // Forty preset ONUs are queued and two of them go out. In the next cycle a
  // swap gives new presets to the ONUs at the buffer head, behind it in the
  // buffer, in the fetch pipeline and in the FIFO, and turns off the one whose
  // fetch starts in that cycle. Every replaced update must keep its place.
  task automatic replaced_in_place();
    const int FIRST = 20;
    int renewed[4] = '{FIRST + 2, FIRST + 3, FIRST + 4, FIRST + 7};
    logic [NONU-1:0] ch;
    logic [63:0] ent;
    int expected[8];
    int t0;

    restart();
    ch = '0;
    for (int o = FIRST; o < FIRST + 40; o++) begin
      ent = '0;
      ent[33:32] = 2'd2;
      ent[21:0] = 22'(100 + o);
      tbl[o] = ent;
      model_swap(o, ent);
      ch[o] = 1'b1;
    end
    @(posedge clk);
    pulse_swap(ch);
    settle(1500);
    check_state("before the replacing swap");

    // two updates out, eqd_ready low from the swap on
    pull_direct = 1;
    eqd_ready <= 1'b0;
    open_map();
    eqd_ready <= 1'b1;
    repeat (2) @(posedge clk);
    eqd_ready <= 1'b0;
    ch = '0;
    foreach (renewed[k]) begin
      ent = '0;
      ent[33:32] = 2'd2;
      ent[21:0] = 22'(7000 + renewed[k]);
      tbl[renewed[k]] = ent;
      model_swap(renewed[k], ent);
      ch[renewed[k]] = 1'b1;
    end
    tbl[FIRST+5] = '0;
    model_swap(FIRST + 5, '0);
    ch[FIRST+5] = 1'b1;
    pulse_swap(ch);
    if (pull_count != 2 || dut.head_onu != 8'(FIRST + 2) || dut.u_upd.buf_count_reg != 6'd2 ||
        !dut.u_upd.f1_valid_reg || dut.u_upd.f1_onu_reg != 8'(FIRST + 4) ||
        !dut.u_upd.q_pop || dut.u_upd.q_onu != 8'(FIRST + 5))
      fail("replacing swap missed the head, buffer and fetch positions");

    // the rest of the map once the swap has been read
    settle(600);
    pull_direct = 0;
    t0 = cyc;
    while (pull_count < 8 && cyc - t0 < 60) @(posedge clk);
    pull_on = 0;
    @(posedge clk);
    expected = '{FIRST, FIRST + 1, FIRST + 2, FIRST + 3, FIRST + 4, FIRST + 6, FIRST + 7, FIRST + 8};
    if (map_list.size() != 8) fail($sformatf("map with %0d updates after the swap", map_list.size()));
    foreach (expected[k]) begin
      if (map_list[k] != expected[k])
        fail($sformatf("update %0d of the map for ONU %0d, expected ONU %0d", k, map_list[k],
                       expected[k]));
    end
    close_map(0, 20);
    cutoff();
    while (exp_q.size() != 0) begin
      one_map(0, 20, 0);
      cutoff();
    end
    settle(100);
    check_state("after the replaced updates");
  endtask

  initial begin
    int unsigned seed;
    int a, b, c, d, e5;
    logic [NONU-1:0] ch;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    clear_model();

    repeat (5) @(posedge clk);
    rst <= 1'b0;
    repeat (5) @(posedge clk);
    if (!range_init_done) fail("range_init_done low after reset");
    if (onu_active !== '0 || grant_en !== '0) fail("ONUs active after reset");
    cutoff();

    // first swap: a mix of modes, mostly preset
    ch = '0;
    for (int k = 0; k < 48; k++) ch[$urandom_range(0, NONU-1)] = 1'b1;
    // the last ONU of the scan, so range_swap_busy must wait for the whole scan
    ch[NONU-1] = 1'b1;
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
    replaced_in_place();

    // WINDOW PHASE
    // Reset in the middle, then range, discover and re-range with the time
    // base running.
    restart();
    cfg_qw_allow  = 17'd60000;
    cfg_resp_time = 16'd20;
    cfg_eqd_max   = 22'd1600000;
    tb_run = 1;
    repeat (20) @(posedge clk);

    // ranged at random, at exactly EQD_MAX, after a silent and a double
    // answer, and one bit beyond EQD_MAX until it fails
    swap_range(5, $urandom_range(0, 1600000));
    swap_range(9, 1600000);
    swap_range(12, $urandom_range(0, 1600000));
    behav[12] = '{1, 2, 0};
    swap_range(200, 1600001);
    run_frames(26);
    if (win_out || exp_ranged.size() != 0 || exp_fail.size() != 0)
      fail($sformatf("ranging of the first ONUs not finished: out %0d ranged %0d failed %0d",
                     win_out, exp_ranged.size(), exp_fail.size()));
    check_state("after the first ranging");
    if (!onu_active[5] || !onu_active[9] || !onu_active[12] || onu_active[200])
      fail("ranged ONUs not in service");

    // discovery on command, 40 answers into a log of 32
    cfg_disc_spread = 17'd2000;
    @(posedge clk);
    disc_now <= 1'b1;
    @(posedge clk);
    disc_now <= 1'b0;
    disc_pend = 1;
    run_frames(4);
    if (disc_log_level != 6'd32) fail($sformatf("discovery log holds %0d", disc_log_level));
    for (int k = 0; k < 32; k++) begin
      logic [21:0] want;
      want = {5'(logged_bits[k] % 32), 17'((logged_bits[k] / 32) % FRAMEW)};
      if (!disc_log_valid || disc_log_data != want)
        fail($sformatf("log entry %0d %h, expected %h", k, disc_log_data, want));
      @(posedge clk);
      disc_log_pop <= 1'b1;
      @(posedge clk);
      disc_log_pop <= 1'b0;
      @(posedge clk);
    end
    if (disc_log_valid || n_ovf != exp_ovf) fail($sformatf("log overflow %0d, expected %0d", n_ovf,
                                                           exp_ovf));

    // windows of two parts, answers in each part
    cfg_qw_allow = 17'd30000;
    swap_range(77, 1599000);
    swap_range(78, 1000);
    run_frames(6);

    // a grant that would cross the frame end starts the next frame
    cfg_qw_allow = 17'd50100;
    swap_range(79, $urandom_range(0, 1600000));
    run_frames(4);
    cfg_qw_allow = 17'd30000;

    // an aborted map cancels the window, which comes again
    swap_range(90, $urandom_range(0, 1600000));
    abort_tag = int'(((abs_now % FRAMEW) < CUT_WORD - 500) ? abs_now / FRAMEW + 2 : abs_now / FRAMEW + 3);
    run_frames(6);
    abort_tag = -1;

    // a slip cancels the window, which comes again
    swap_range(95, $urandom_range(0, 1600000));
    slip_next = 1;
    run_frames(6);

    // a slip 1 to 3 cycles after the cutoff cancels the window it decided,
    // and the ONU is ranged at the next cutoff
    for (int k = 1; k <= 3; k++) begin
      swap_range(100 + k, $urandom_range(0, 1600000));
      slip_early = k;
      run_frames(6);
    end

    // the same for a discovery window, which is not decided again
    @(posedge clk);
    disc_now <= 1'b1;
    @(posedge clk);
    disc_now <= 1'b0;
    disc_pend = 1;
    slip_early = 3;
    run_frames(3);
    if (n_slip_early != 4 || slip_early != 0)
      fail($sformatf("%0d windows cancelled by an early slip", n_slip_early));

    // a swap cancels the window of its ONU
    swap_range(96, $urandom_range(0, 1600000));
    swap_next = 1;
    run_frames(5);

    // a suspended ONU is ranged again and gets the same EqD
    e5 = exp_eqd[5];
    @(posedge clk);
    mon_suspend_valid <= 1'b1;
    mon_suspend_onu   <= 8'd5;
    @(posedge clk);
    mon_suspend_valid <= 1'b0;
    exp_active[5] = 0;
    exp_state[5] = `PK_OST_SUSPENDED;
    model_wait[5] = 1;
    repeat (20) @(posedge clk);
    check_state("after the suspension");
    run_frames(6);
    check_state("after the second ranging");
    if (ocx[5][21:0] != 22'(e5) || !onu_active[5]) fail("second ranging gave another EqD");

    // periodic discovery, no answers
    disc_answers = 0;
    cfg_disc_period = 16'd2;
    run_frames(9);
    cfg_disc_period = 16'd0;
    run_frames(4);
    if (n_disc < 3) fail($sformatf("%0d discovery windows", n_disc));

    // a drift correction goes out as an update and is reported done
    while (!mon_eqd_ready) @(posedge clk);
    mon_eqd_valid <= 1'b1;
    mon_eqd_onu   <= 8'd9;
    mon_eqd_value <= 22'd1234567;
    @(posedge clk);
    while (!mon_eqd_ready) @(posedge clk);
    mon_eqd_valid <= 1'b0;
    exp_eqd[9] = 22'd1234567;
    exp_val[9] = 22'd1234567;
    exp_q.push_back(9);
    pending[9] = 1;
    run_frames(3);
    repeat (4000) @(posedge clk);
    check_state("at the end of the window phase");
    if (exp_done_onu.size() != 0) fail("update done not reported");
    if (n_ok != 12 || n_failed != 1 || n_two < 2 || n_cancel != 7 || n_done < 9 || n_straddle == 0)
      fail($sformatf("window coverage: ranged %0d failed %0d two-part %0d cancelled %0d done %0d",
                     n_ok, n_failed, n_two, n_cancel, n_done));
    $display("range: windows %0d, ranged %0d, failed %0d, two-part %0d, cancelled %0d, log overflow %0d",
             n_windows, n_ok, n_failed, n_two, n_cancel, n_ovf);
    $display("range: swap busy %0d times, %0d cycles", busy_runs, busy_high);
    if (busy_runs < 3 || busy_high < 300) fail("range_swap_busy seen too seldom");
    $display("PASS range");
    $finish;
  end

endmodule
