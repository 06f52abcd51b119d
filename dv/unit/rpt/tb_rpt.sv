// pk_rpt with a model of the SLA port and of context op acceptance.
`timescale 1ns / 1ps
`include "pk_defs.vh"

module tb_rpt;

  localparam int WATCHDOG = 400000;

  // CLOCK AND DUT
  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic                    rst = 1'b1;
  logic                    sys_ready = 1'b0;
  logic                    s_rpt_tvalid = 1'b0;
  logic                    s_rpt_tready;
  logic [`PK_STREAM_W-1:0] s_rpt_tdata = '0;
  logic [ `PK_FRAME_W-1:0] tb_frame = 32'd100;
  logic                    tb_cutoff = 1'b0;
  logic                    tb_slip = 1'b0;
  logic [             1:0] tb_mod3;
  logic [ `PK_NUM_ONU-1:0] onu_active = '0;
  logic                    bank_sel = 1'b0;
  logic [ `PK_NUM_ONU-1:0] run_grant_en;
  logic                    run_bank;
  logic                    bank_hold;
  logic                    cfg_swap = 1'b0;
  logic [ `PK_NUM_ONU-1:0] cfg_block_moved = '0;
  logic                    moved_wr_en = 1'b0;
  logic [   `PK_ALLOC_W:0] moved_wr_addr = '0;
  logic                    moved_wr_data = 1'b0;
  logic                    sla_rd_en;
  logic [ `PK_ALLOC_W-1:0] sla_rd_addr;
  logic                    sla_rd_gnt;
  logic                    sla_rd_valid = 1'b0;
  logic [           127:0] sla_rd_data = '0;
  logic                    ctx_op_valid;
  logic                    ctx_op_ready = 1'b0;
  logic [ `PK_ALLOC_W-1:0] ctx_op_addr;
  logic [    `PK_OP_W-1:0] ctx_op_code;
  logic [            63:0] ctx_op_arg;
  logic                    dba_done = 1'b0;
  logic                    rpt_drained;
  logic                    run_start;
  logic                    cutoff_drop;
  logic [ `PK_FRAME_W-1:0] run_frame;
  logic                    rpt_init_done;
  logic                    ev_accepted;
  logic [  `PK_DROP_N-1:0] ev_drop;

  pk_rpt dut (
      .clk            (clk),
      .rst            (rst),
      .sys_ready      (sys_ready),
      .s_rpt_tvalid   (s_rpt_tvalid),
      .s_rpt_tready   (s_rpt_tready),
      .s_rpt_tdata    (s_rpt_tdata),
      .tb_frame       (tb_frame),
      .tb_cutoff      (tb_cutoff),
      .tb_slip        (tb_slip),
      .tb_mod3        (tb_mod3),
      .onu_active     (onu_active),
      .bank_sel       (bank_sel),
      .cfg_swap       (cfg_swap),
      .cfg_block_moved(cfg_block_moved),
      .moved_wr_en    (moved_wr_en),
      .moved_wr_addr  (moved_wr_addr),
      .moved_wr_data  (moved_wr_data),
      .sla_rd_en      (sla_rd_en),
      .sla_rd_addr    (sla_rd_addr),
      .sla_rd_gnt     (sla_rd_gnt),
      .sla_rd_valid   (sla_rd_valid),
      .sla_rd_data    (sla_rd_data),
      .ctx_op_valid   (ctx_op_valid),
      .ctx_op_ready   (ctx_op_ready),
      .ctx_op_addr    (ctx_op_addr),
      .ctx_op_code    (ctx_op_code),
      .ctx_op_arg     (ctx_op_arg),
      .dba_done       (dba_done),
      .plan_idle      (1'b1),
      .rpt_drained    (rpt_drained),
      .run_cutoff     (run_start),
      .cutoff_drop    (cutoff_drop),
      .run_frame      (run_frame),
      .run_mod3       (),
      .run_grant_en   (run_grant_en),
      .run_bank       (run_bank),
      .bank_hold      (bank_hold),
      .rpt_init_done  (rpt_init_done),
      .ev_accepted    (ev_accepted),
      .ev_drop        (ev_drop)
  );

  assign tb_mod3 = 2'(tb_frame % 3);

  // RECENT RUNS MODEL
  // Newest first: the frame each run plans, its grant-enable vector and the swaps
  // before the cycle in which it started. A run older than the last swap counts
  // for a report accepted in a frame before the swap frame, and for an allocation
  // the last swap kept with its ONU and block.
  int unsigned run_frame_q[$];
  logic [`PK_NUM_ONU-1:0] run_onus_q[$];
  int unsigned run_swaps_q[$];
  int unsigned n_swaps = 0;
  int unsigned n_swaps_prev = 0;  // swaps up to the cycle before
  logic bank_sel_d1 = 1'b0;
  logic [15:0] swap_frame = '0;
  int unsigned n_hist_used = 0;
  int unsigned n_hist_aged = 0;
  int unsigned n_hist_dropped = 0;  // used but for a swap
  int unsigned n_hist_old = 0;  // used from a run before the swap, by a report before it
  int unsigned n_hist_kept = 0;  // used from a run before the swap, by a kept allocation

  // Entries 2:0 in use for a report of frame sent and ONU onu, tags in 11:3
  function automatic logic [11:0] runs_use(logic [15:0] sent, logic [7:0] onu, int swaps,
                                           bit old_runs);
    logic [11:0] r = '0;
    for (int s = 0; s < 3; s++) begin
      foreach (run_frame_q[i]) begin
        if ((old_runs || run_swaps_q[i] == swaps) && run_onus_q[i][onu] &&
            run_frame_q[i] % 3 == s) begin
          logic [15:0] age = 16'(run_frame_q[i]) - sent;
          r[s] = age >= 1 && age <= 4;
          r[3+3*s+:3] = 3'(run_frame_q[i]);
          break;
        end
      end
    end
    return r;
  endfunction

  // Which history entries of the report's allocation belong to frames F + 1 to F + 4, with
  // the tag each must carry, for a report accepted in frame frame and looked up after swaps
  // swaps, the last of them in frame last_swap
  function automatic logic [11:0] hist_use(logic [63:0] beat, logic [15:0] frame, int swaps,
                                           logic [15:0] last_swap, bit kept);
    logic [15:0] sent = frame - 16'(3'(frame[2:0] - beat[26:24]));
    logic [15:0] lead = last_swap - frame;
    logic before_swap = lead != 0 && !lead[15];
    logic [11:0] r = runs_use(sent, beat[23:16], swaps, before_swap || kept);
    logic [11:0] unswapped = runs_use(sent, beat[23:16], swaps, 1);
    logic [11:0] new_runs = runs_use(sent, beat[23:16], swaps, 0);
    for (int s = 0; s < 3; s++) begin
      if (r[s] && !new_runs[s] && before_swap) n_hist_old++;
      if (r[s] && !new_runs[s] && !before_swap) n_hist_kept++;
      if (r[s]) n_hist_used++;
      else if (unswapped[s]) n_hist_dropped++;
      else n_hist_aged++;
    end
    return r;
  endfunction

  // SLA TABLE AND PORT MODEL
  // Two banks as in pk_csr. A lookup reads the bank active in its granted cycle,
  // and each lookup leaves its entry and the swap count for the outcome check.
  logic [127:0] sla[2][`PK_NUM_ALLOC];
  logic bank = 1'b0;
  int unsigned gnt_pct = 60;
  logic gnt_allow = 1'b0;
  logic s1_v = 1'b0, s2_v = 1'b0;
  logic [127:0] s1_d, s2_d;
  logic [127:0] look_entry_q[$];
  int unsigned look_swaps_q[$];
  logic [15:0] look_swap_frame_q[$];
  bit look_kept_q[$];  // kept by the last swap, before the block test
  logic [`PK_NUM_ONU-1:0] look_block_q[$];

  // MOVED BITS MODEL
  // As pk_csr: the bank of the next swap is written before it, one bit a cycle,
  // and the swap waits until the writes are done. keep_next and block_next
  // belong to the next swap, keep_last and block_last to the last one.
  bit keep_next[`PK_NUM_ALLOC];
  bit keep_last[`PK_NUM_ALLOC];
  bit keep_swap[`PK_NUM_ALLOC];  // the swap being taken
  logic [`PK_NUM_ONU-1:0] block_next = '0;
  logic [`PK_NUM_ONU-1:0] block_last = '0;
  logic [`PK_NUM_ONU-1:0] block_swap = '0;
  logic [`PK_ALLOC_W+1:0] moved_wq[$];  // bank, allocation, moved
  int unsigned move_pct = 12;  // chance an allocation changes at a swap
  int unsigned block_pct = 12;  // chance an ONU block moves at a swap
  bit pinned[`PK_NUM_ALLOC];  // never changed at random
  logic [`PK_NUM_ONU-1:0] pinned_block = '0;  // never moved at random

  // The next table in the shadow bank, from a copy of the active bank act: an
  // allocation below 64 moves to another ONU or changes EN, and an ONU block
  // moves. Pinned allocations and blocks draw nothing.
  function automatic void prepare_swap(logic act);
    foreach (sla[0][i]) sla[!act][i] = sla[act][i];
    for (int i = 0; i < `PK_NUM_ALLOC; i++) keep_next[i] = 1'b1;
    for (int i = 0; i < 64; i++) begin
      if (!pinned[i] && $urandom_range(0, 99) < move_pct) begin
        if ($urandom_range(0, 1) == 0) sla[!act][i][103:96] = 8'($urandom);
        else sla[!act][i][127] = !sla[act][i][127];
      end
      keep_next[i] = sla[act][i][127] && sla[!act][i][127] &&
          (sla[act][i][103:96] == sla[!act][i][103:96]);
      moved_wq.push_back({!act, 10'(i), !keep_next[i]});
    end
    for (int i = 0; i < `PK_NUM_ONU; i++)
      block_next[i] = !pinned_block[i] && ($urandom_range(0, 99) < block_pct);
  endfunction

  assign sla_rd_gnt = sla_rd_en && gnt_allow;

  // EXPECTED OUTCOMES
  logic [63:0] sent_q[$];
  logic [15:0] sent_frame_q[$];  // frame of acceptance
  int unsigned epoch_q[$];  // cutoffs seen when the beat was taken
  int unsigned n_cut = 0;
  int unsigned n_at_cut = 0;  // beats taken in the cutoff cycle itself
  logic [63:0] op_q[$];
  logic [`PK_ALLOC_W-1:0] op_addr_q[$];

  int unsigned cyc = 0;
  int unsigned n_acc = 0, n_sent = 0, n_ops = 0;
  int unsigned n_cause[`PK_DROP_N];
  int unsigned ctx_pct = 85;
  int unsigned last_op_cyc = 0;
  int unsigned last_event_cyc = 0;  // last report applied or dropped
  int unsigned n_drained = 0, drained_cyc = 0, cut_cyc = 0;

  // cutoff bookkeeping
  bit held = 0;  // between a cutoff and dba_done
  bit cut_req = 0;
  bit drop_due = 0;  // the next cutoff replaces a kept one
  int unsigned last_cut_cyc = 0;
  int unsigned done_cyc = 0;  // last dba_done, where the drain of a kept cutoff starts
  bit done_req = 0;
  bit dba_done_next = 0;
  bit done_pulse = 0;
  int unsigned n_cut_at_done = 0;
  int unsigned n_drop = 0;
  logic [`PK_FRAME_W-1:0] cut_frames_q[$];  // frame of every cutoff
  logic [`PK_FRAME_W-1:0] run_frames_q[$];  // frame of every run start

  task automatic fail(string msg);
    $display("FAIL rpt: %s at cycle %0d", msg, cyc);
    $fatal(1);
  endtask

  // RUN INPUTS MODEL
  // A cutoff starts a drain when no run is in progress, or at dba_done of the
  // hold when none is kept, and is kept otherwise. A kept cutoff drains at
  // dba_done, and a newer cutoff replaces it. Every run takes onu_active,
  // bank_sel and tb_frame of the cycle of its own cutoff. The drain ends in the
  // cycle before rpt_drained.
  typedef enum logic [1:0] {
    M_FREE,
    M_DRAIN,
    M_HOLD
  } run_state_t;

  run_state_t m_state = M_FREE;
  bit m_kept = 0;
  logic [`PK_NUM_ONU-1:0] m_kept_en = '0;
  logic [`PK_NUM_ONU-1:0] m_run_en = '0;
  logic m_kept_bank = 1'b0;
  logic m_run_bank = 1'b0;
  logic [`PK_FRAME_W-1:0] m_kept_frame = '0;
  logic [`PK_FRAME_W-1:0] m_run_frame = '0;
  int unsigned m_kept_cut = 0;  // cutoff count, as n_cut
  int unsigned m_run_cut = 0;
  bit m_started = 0;  // run_cutoff due
  bit m_dropped = 0;  // cutoff_drop due
  logic m_hold = 1'b0;  // bank_hold due

  // bank flips by the state they find, and what follows from them
  int unsigned n_flip_idle = 0;
  int unsigned n_flip_drain = 0;
  int unsigned n_flip_hold = 0;
  int unsigned n_flip_kept = 0;
  int unsigned n_kept_flipped = 0;  // drain of a cutoff kept across a flip
  int unsigned n_start_at_done = 0;  // kept cutoff drains at dba_done, new cutoff in that cycle
  int unsigned n_start_at_done_flip = 0;  // the same, the two cutoffs on different banks
  int unsigned n_fall_end = 0;  // bank_hold falls as the last run of the old bank ends
  int unsigned n_fall_busy = 0;  // bank_hold falls with a run in progress
  int unsigned n_kept_only = 0;  // cycles with only the kept cutoff on the other bank

  task automatic check_run_inputs();
    if (rpt_drained) begin
      if (m_state != M_DRAIN) fail("drained with no drain in progress");
      m_state = M_HOLD;
    end
    if (run_start !== m_started)
      fail($sformatf("run_cutoff %b, expected %b", run_start, m_started));
    if (run_start && run_frame !== m_run_frame)
      fail($sformatf("run of frame %0d, expected %0d", run_frame, m_run_frame));
    if (cutoff_drop !== m_dropped)
      fail($sformatf("cutoff_drop %b, expected %b", cutoff_drop, m_dropped));
    if (run_grant_en !== m_run_en)
      fail($sformatf("run_grant_en %h, expected %h", run_grant_en, m_run_en));
    if (run_bank !== m_run_bank) fail($sformatf("run_bank %b, expected %b", run_bank, m_run_bank));
    if (bank_hold !== m_hold) fail($sformatf("bank_hold %b, expected %b", bank_hold, m_hold));
  endtask

  // The model one cycle on, from the inputs of this cycle. bank_hold is
  // registered, so it shows the run and the kept cutoff of the cycle before.
  task automatic step_run_model();
    bit hold_end = (m_state == M_HOLD) && dba_done;
    bit start = ((m_state == M_FREE) && tb_cutoff) || (hold_end && (m_kept || tb_cutoff));
    bit keep = tb_cutoff && !(start && !m_kept);
    logic hold_next = ((m_state != M_FREE) && (m_run_bank != bank_sel)) ||
        (m_kept && (m_kept_bank != bank_sel));

    // cover
    if (cfg_swap) begin
      if (m_state == M_FREE && !m_kept) n_flip_idle++;
      if (m_state == M_DRAIN) n_flip_drain++;
      if (m_state == M_HOLD) n_flip_hold++;
      if (m_kept) n_flip_kept++;
    end
    if (start && m_kept && m_kept_bank != bank_sel) n_kept_flipped++;
    if (m_kept && m_kept_bank != bank_sel && m_run_bank == bank_sel) n_kept_only++;
    if (hold_end && m_kept && tb_cutoff) begin
      n_start_at_done++;
      if (m_kept_bank != bank_sel) n_start_at_done_flip++;
    end
    if (m_hold && !hold_next) begin
      if (m_state == M_FREE) n_fall_end++;
      else n_fall_busy++;
    end

    // next cycle
    m_hold = hold_next;
    m_started = start;
    m_dropped = keep && m_kept && !hold_end;
    if (start) begin
      m_run_en    = m_kept ? m_kept_en : onu_active;
      m_run_bank  = m_kept ? m_kept_bank : bank_sel;
      m_run_frame = m_kept ? m_kept_frame : tb_frame;
      m_run_cut   = m_kept ? m_kept_cut : n_cut;
      m_state     = M_DRAIN;
    end else if (hold_end) begin
      m_state = M_FREE;
    end
    if (keep) begin
      m_kept       = 1;
      m_kept_en    = onu_active;
      m_kept_bank  = bank_sel;
      m_kept_frame = tb_frame;
      m_kept_cut   = n_cut;
    end else if (start) begin
      m_kept = 0;
    end
  endtask

  // Counts of the bank flip cases, each of which the test must reach
  task automatic bank_cover(string name);
    $display(
        "%s: bank flips idle %0d, in a drain %0d, in a hold %0d, with a cutoff kept %0d",
        name, n_flip_idle, n_flip_drain, n_flip_hold, n_flip_kept);
    $display(
        "%s: kept across a flip %0d, kept drain at dba_done with a cutoff %0d (%0d across a flip), bank_hold falls at a run end %0d, at a run start %0d, cycles held by the kept cutoff alone %0d",
        name, n_kept_flipped, n_start_at_done, n_start_at_done_flip, n_fall_end, n_fall_busy,
        n_kept_only);
    if (n_flip_idle == 0 || n_flip_drain == 0 || n_flip_hold == 0 || n_flip_kept == 0)
      fail("a bank flip case not reached");
    if (n_kept_flipped == 0 || n_start_at_done == 0 || n_start_at_done_flip == 0)
      fail("no kept cutoff across a flip or no kept drain at dba_done with a cutoff");
    if (n_fall_end == 0 || n_fall_busy == 0) fail("a bank_hold fall not reached");
    if (n_kept_only == 0) fail("bank_hold never due to the kept cutoff alone");
  endtask

  // pk_rpt tests onu_active two cycles before the outcome, and the bench can
  // change the vector in any cycle, so the inactive test takes it from then.
  logic [`PK_NUM_ONU-1:0] active_d1 = '0;
  logic [`PK_NUM_ONU-1:0] active_d2 = '0;

  // Expected drop cause per the report format, -1 when applied
  function automatic int expect_cause(logic [63:0] beat, logic [15:0] frame, logic [127:0] e);
    logic [2:0] age;
    if ((beat & `PK_RPT_RSVD_MASK) != 0) return `PK_DROP_RSVD;
    if (beat[11:0] >= 12'd1024) return `PK_DROP_RANGE;
    if (!e[127]) return `PK_DROP_DISABLED;
    if (e[103:96] != beat[23:16]) return `PK_DROP_ONU;
    if (!active_d2[beat[23:16]]) return `PK_DROP_INACTIVE;
    age = frame[2:0] - beat[26:24];
    if (age > 3'd3) return `PK_DROP_TAG;
    return -1;
  endfunction

  // STIMULUS STATE
  bit active_churn = 0;  // onu_active changes at every cutoff
  logic [`PK_NUM_ONU-1:0] active_q[$];  // vectors asked for by the sequence
  bit churn_now = 0;
  bit churn_next = 0;
  logic [63:0] beat_q[$];  // directed beats, ahead of the random source
  logic [`PK_ALLOC_W+63:0] op_seen_q[$];  // allocation and argument of every op taken
  bit src_en = 0;
  int unsigned swap_cyc = 0;  // cycle of the next swap, none when past
  int unsigned frame_steps = 0;  // frame steps asked for by the sequence
  int unsigned src_pct = 70;
  int unsigned src_mode = 0;  // 0 mixed, 1 all valid

  function automatic logic [`PK_NUM_ONU-1:0] random_active();
    logic [`PK_NUM_ONU-1:0] active;
    for (int i = 0; i < `PK_NUM_ONU; i++) active[i] = ($urandom_range(0, 5) != 0);
    return active;
  endfunction

  function automatic logic [63:0] make_beat();
    logic [63:0] b;
    logic [ 9:0] a;
    b = '0;
    a = 10'($urandom_range(0, 63));
    b[11:0] = {2'b00, a};
    b[23:16] = sla[bank][a][103:96];
    b[26:24] = tb_frame[2:0] - 3'($urandom_range(0, 3));
    b[55:32] = 24'($urandom);
    if (src_mode == 0) begin
      case ($urandom_range(
          0, 11
      ))
        0: b = b | ({$urandom, $urandom} & `PK_RPT_RSVD_MASK);
        1: b[11:10] = 2'($urandom_range(1, 3));
        2: b[23:16] = 8'($urandom);
        3: b[26:24] = 3'($urandom);
        4: begin
          b = b | ({$urandom, $urandom} & `PK_RPT_RSVD_MASK);
          b[11:10] = 2'($urandom_range(1, 3));
        end
        5: b[9:0] = 10'($urandom_range(64, 1023));
        default: ;
      endcase
    end
    return b;
  endfunction

  // PER-CYCLE MODEL
  always @(posedge clk) begin
    int cause;
    logic [127:0] entry;
    cyc <= cyc + 1;
    if (cyc > WATCHDOG) fail("watchdog");

    // SLA port: data three cycles after the granted cycle, junk otherwise
    s1_v <= sla_rd_en && sla_rd_gnt;
    s1_d <= sla[bank][sla_rd_addr];
    s2_v <= s1_v;
    s2_d <= s1_d;
    sla_rd_valid <= s2_v;
    sla_rd_data <= s2_v ? s2_d : {$urandom, $urandom, $urandom, $urandom};
    gnt_allow <= ($urandom_range(0, 99) < gnt_pct);
    active_d1 <= onu_active;
    active_d2 <= active_d1;
    bank_sel_d1 <= bank_sel;

    if (!rst) begin
      check_run_inputs();

      // A drop follows only a cutoff that replaces a kept one, one cycle later.
      if (cutoff_drop) begin
        if (!drop_due || cyc != last_cut_cyc + 1) fail("drop pulse without a replaced kept cutoff");
        n_drop++;
      end
      if (tb_cutoff) begin
        last_cut_cyc = cyc;
        cut_frames_q.push_back(tb_frame);
      end
      if (run_start) run_frames_q.push_back(run_frame);
      if (dba_done) done_cyc = cyc;
      if (dba_done && tb_cutoff) n_cut_at_done++;

      // runs and swaps in the order pk_rpt sees them: a run that starts in a
      // swap cycle is old, and a lookup granted in a swap cycle sees the swap
      if (rpt_drained) begin
        run_frame_q.push_front(m_run_frame + 2);
        run_onus_q.push_front(m_run_en);
        // A run that plans from the bank of before the last swap is old.
        run_swaps_q.push_front((m_run_bank != bank_sel_d1) ? n_swaps_prev - 1 : n_swaps_prev);
        if (run_frame_q.size() > 6) begin
          void'(run_frame_q.pop_back());
          void'(run_onus_q.pop_back());
          void'(run_swaps_q.pop_back());
        end
      end
      n_swaps_prev = n_swaps;
      if (cfg_swap) begin
        n_swaps++;
        swap_frame = tb_frame[15:0];
        keep_last  = keep_swap;
        block_last = block_swap;
      end
      if (sla_rd_en && sla_rd_gnt) begin
        look_entry_q.push_back(sla[bank][sla_rd_addr]);
        look_swaps_q.push_back(n_swaps);
        look_swap_frame_q.push_back(swap_frame);
        look_kept_q.push_back(keep_last[sla_rd_addr]);
        look_block_q.push_back(block_last);
      end

      // beats taken
      if (s_rpt_tvalid && s_rpt_tready) begin
        if (!sys_ready) fail("beat taken while not ready");
        sent_q.push_back(s_rpt_tdata);
        sent_frame_q.push_back(tb_frame[15:0]);
        epoch_q.push_back(n_cut);
        if (tb_cutoff) n_at_cut++;
        n_sent++;
      end

      // outcome of the oldest report
      if (ev_accepted || ev_drop != 0) begin
        last_event_cyc = cyc;
        if (sent_q.size() == 0) fail("event without a report");
        if (ev_accepted && ev_drop != 0) fail("accepted and dropped together");
        if (!$onehot0(ev_drop)) fail($sformatf("drop causes not one-hot: %b", ev_drop));
        if (m_state != M_FREE && epoch_q[0] >= m_run_cut)
          fail("report after the mark applied before dba_done");
        entry = '0;
        if ((sent_q[0] & `PK_RPT_RSVD_MASK) == 0 && sent_q[0][11:10] == 2'd0) begin
          if (look_entry_q.size() == 0) fail("report outcome without a lookup");
          entry = look_entry_q[0];
        end
        cause = expect_cause(sent_q[0], sent_frame_q[0], entry);
        if (cause < 0 && !ev_accepted)
          fail($sformatf("report %h dropped (%b), expected applied", sent_q[0], ev_drop));
        if (cause >= 0 && !ev_drop[cause])
          fail($sformatf(
               "report %h: drop %b accepted %0d, expected cause %0d",
               sent_q[0],
               ev_drop,
               ev_accepted,
               cause
               ));
        if (cause < 0) begin
          op_addr_q.push_back(sent_q[0][9:0]);
          op_q.push_back({
                         4'd0,
                         hist_use(
                             sent_q[0],
                             sent_frame_q[0],
                             look_swaps_q[0],
                             look_swap_frame_q[0],
                             look_kept_q[0] && !look_block_q[0][sent_q[0][23:16]]
                         ),
                         sent_frame_q[0],
                         5'd0,
                         sent_q[0][26:24],
                         sent_q[0][55:32]
                         });
          n_acc++;
        end else n_cause[cause]++;
        if ((sent_q[0] & `PK_RPT_RSVD_MASK) == 0 && sent_q[0][11:10] == 2'd0) begin
          void'(look_entry_q.pop_front());
          void'(look_swaps_q.pop_front());
          void'(look_swap_frame_q.pop_front());
          void'(look_kept_q.pop_front());
          void'(look_block_q.pop_front());
        end
        void'(sent_q.pop_front());
        void'(sent_frame_q.pop_front());
        void'(epoch_q.pop_front());
      end

      // context ops, in report order
      if (ctx_op_valid && ctx_op_ready) begin
        if (op_q.size() == 0) fail("context op without an applied report");
        if (ctx_op_code !== `PK_OP_REPORT || ctx_op_addr !== op_addr_q[0] || ctx_op_arg !== op_q[0])
          fail($sformatf(
               "op %0d %0d %h, expected %0d %h",
               ctx_op_code,
               ctx_op_addr,
               ctx_op_arg,
               op_addr_q[0],
               op_q[0]
               ));
        void'(op_q.pop_front());
        void'(op_addr_q.pop_front());
        last_op_cyc = cyc;
        op_seen_q.push_back({ctx_op_addr, ctx_op_arg});
        n_ops++;
      end

      // drain
      if (rpt_drained) begin
        if (!held) fail("drained without a cutoff");
        if (n_drained != 0) fail("second drained pulse for one cutoff");
        if (epoch_q.size() != 0 && epoch_q[0] < m_run_cut)
          fail("drained with reports before the mark left");
        if (op_q.size() != 0) fail("drained with context ops pending");
        if (n_ops != 0 && cyc - last_op_cyc < 8) fail("drained before the last op reached the RAM");
        // Dropped reports at the end of the marked run make no op, so the
        // bound runs from the later of the last op and the last outcome.
        if (last_op_cyc > cut_cyc && last_op_cyc > done_cyc && cyc - last_op_cyc > 12 &&
            cyc - last_event_cyc > 12)
          fail("drained late after the last op and the last report outcome");
        n_drained++;
        drained_cyc = cyc;
      end

      step_run_model();
    end

    // stream source, TDATA held while stalled
    if (!s_rpt_tvalid || s_rpt_tready) begin
      s_rpt_tvalid <= 1'b0;
      if (beat_q.size() != 0) begin
        s_rpt_tvalid <= 1'b1;
        s_rpt_tdata  <= beat_q.pop_front();
      end else if (src_en && (src_mode == 1 || $urandom_range(0, 99) < src_pct)) begin
        s_rpt_tvalid <= 1'b1;
        s_rpt_tdata  <= make_beat();
      end
    end

    ctx_op_ready <= ($urandom_range(0, 99) < ctx_pct);

    // moved bits of the next swap, none in a swap cycle
    moved_wr_en  <= 1'b0;
    if (moved_wq.size() != 0 && !cfg_swap) begin
      logic [`PK_ALLOC_W+1:0] w;
      w = moved_wq.pop_front();
      moved_wr_en   <= 1'b1;
      moved_wr_addr <= w[`PK_ALLOC_W+1:1];
      moved_wr_data <= w[0];
    end

    // swap one cycle after a frame start, once its moved bits are written
    cfg_swap <= 1'b0;
    if (!rst && cyc + 1 == swap_cyc && moved_wq.size() != 0) swap_cyc++;
    // frame number, from this block alone
    tb_frame <= tb_frame + frame_steps + ((!rst && cyc + 1 == swap_cyc) ? 1 : 0);
    frame_steps = 0;
    if (!rst && cyc == swap_cyc) begin
      cfg_swap <= 1'b1;
      cfg_block_moved <= block_next;
      bank <= !bank;
      bank_sel <= !bank;
      keep_swap  = keep_next;
      block_swap = block_next;
      prepare_swap(!bank);
    end

    // cutoff pulse on request
    tb_cutoff <= 1'b0;
    churn_now = churn_next;
    churn_next = 0;
    if (cut_req) begin
      cut_req = 0;
      tb_cutoff <= 1'b1;
      held = 1;
      cut_cyc = cyc;
      n_cut++;
      churn_now  = active_churn;
      churn_next = active_churn;
    end
    // A new vector in the cutoff cycle and another in the cycle after, so that
    // a run takes neither the vector of its drain start nor a neighbour's.
    if (churn_now) onu_active <= random_active();
    else if (active_q.size() != 0) onu_active <= active_q.pop_front();
    // dba_done in the cycle of a cutoff, on request
    if (done_req) begin
      done_req = 0;
      dba_done <= 1'b1;
    end else if (done_pulse) begin
      dba_done <= 1'b0;
    end
    done_pulse = dba_done_next;
    dba_done_next = 0;
  end

  // SEQUENCE HELPERS
  task automatic quiesce();
    // every beat sent has its outcome and every op was taken
    src_en = 0;
    @(posedge clk);
    while (s_rpt_tvalid) @(posedge clk);
    repeat (2) @(posedge clk);
    while (sent_q.size() != 0 || op_q.size() != 0 || ctx_op_valid) @(posedge clk);
    repeat (4) @(posedge clk);
  endtask

  task automatic new_frame(int step);
    // Whole vectors only: Verilator 5.052 applied a non-blocking assignment to
    // an element indexed by a loop for the last index alone.
    frame_steps += step;
    active_q.push_back(random_active());
    @(posedge clk);
  endtask

  // dba_done, and the next frame before the next cutoff
  task automatic end_run();
    dba_done <= 1'b1;
    held = 0;
    frame_steps += 1;
    @(posedge clk);
    dba_done <= 1'b0;
  endtask

  task automatic run_cutoff(int unsigned lead, int unsigned hold_cycles);
    int unsigned t0;
    // cutoff while the stream runs, then check the hold and drain
    src_en = 1;
    repeat (lead) @(posedge clk);
    n_drained = 0;
    cut_req = 1;
    t0 = cyc;
    @(posedge clk);
    while (n_drained == 0) begin
      @(posedge clk);
      if (cyc - t0 > 3000) fail("no drained pulse after the cutoff");
    end
    // the run: beats keep coming into the FIFO and stay there
    repeat (hold_cycles) @(posedge clk);
    if (n_drained != 1) fail("drained pulse count");
    if (epoch_q.size() != 0 && epoch_q[0] != n_cut) fail("report before the mark still waiting");
    end_run();
  endtask

  // dba_done with a kept cutoff, whose drain follows
  task automatic end_run_kept();
    dba_done <= 1'b1;
    frame_steps += 1;
    @(posedge clk);
    dba_done <= 1'b0;
  endtask

  // A cutoff that a realign brings, one frame on
  task automatic realign_cutoff(bit drops);
    frame_steps += 1;
    drop_due = drops;
    cut_req = 1;
    repeat (3) @(posedge clk);
    drop_due = 0;
  endtask

  task automatic wait_drained();
    int unsigned t0 = cyc;
    while (n_drained == 0) begin
      @(posedge clk);
      if (cyc - t0 > 5000) fail("no drained pulse");
    end
  endtask

  // The run in progress, the run of the kept cutoff after it, then quiet
  task automatic finish_kept();
    wait_drained();
    repeat (5) @(posedge clk);
    n_drained = 0;
    end_run_kept();
    wait_drained();
    repeat (5) @(posedge clk);
    end_run();
    quiesce();
  endtask

  // A swap, which flips bank_sel, as soon as the moved bits of the last one
  // are written. Returns in the cycle of the flip.
  task automatic flip();
    int unsigned swaps = n_swaps;
    while (moved_wq.size() != 0) @(posedge clk);
    swap_cyc = cyc + 2;
    while (n_swaps == swaps) @(posedge clk);
  endtask

  // A run whose hold gets a kept cutoff, replaced by a newer one in some
  // rounds, with a bank flip before the run (phase 0), early in its drain (1),
  // in the hold before the kept cutoff (2), while it is kept (3), between it
  // and a newer cutoff that replaces it (4), or both in the hold before it and
  // while it is kept (5). The kept cutoff drains at dba_done, with a new
  // cutoff in that cycle when cut_at_done is set.
  // pk_csr never flips twice in one run, because copy-back waits for bank_hold
  // to fall, but with two flips only the kept cutoff holds the bank.
  task automatic kept_round(int unsigned lead, int unsigned hold_cycles, int phase,
                            bit cut_at_done);
    src_en = 1;
    while (moved_wq.size() != 0) @(posedge clk);
    if (phase == 0) flip();
    repeat (lead) @(posedge clk);
    n_drained = 0;
    cut_req = 1;
    if (phase == 1) swap_cyc = cyc + 4;
    wait_drained();
    if (phase == 2 || phase == 5) flip();
    repeat ($urandom_range(1, hold_cycles)) @(posedge clk);
    realign_cutoff(0);
    if (phase == 4) flip();
    if (phase == 4 || $urandom_range(0, 2) == 0) begin
      repeat ($urandom_range(1, 40)) @(posedge clk);
      realign_cutoff(1);
    end
    if (phase == 3 || phase == 5) flip();
    repeat ($urandom_range(1, hold_cycles)) @(posedge clk);
    n_drained = 0;
    if (cut_at_done) begin
      frame_steps += 1;
      cut_req = 1;
      done_req = 1;
      dba_done_next = 1;
      repeat (3) @(posedge clk);
      finish_kept();
    end else begin
      end_run_kept();
      wait_drained();
      repeat ($urandom_range(1, hold_cycles)) @(posedge clk);
      end_run();
    end
  endtask

  // Two cutoffs during a run, the second replacing the first, then a cutoff
  // in the cycle of dba_done while one is kept, then two cutoffs during a
  // long drain. Only a replaced cutoff gives a drop, and its frame no run.
  // The bank flips with no run, between the two cutoffs of the first run and
  // after them, while the cutoff before dba_done is kept and during the long
  // drain, so that a replaced cutoff and a kept one each sit on the other
  // bank. pk_csr never flips twice in one run, because copy-back waits for
  // bank_hold to fall, but with two flips only the kept cutoff holds the bank.
  task automatic drop_case();
    logic [`PK_FRAME_W-1:0] want_q[$];
    int unsigned drops;
    active_churn = 1;
    flip();

    // two cutoffs during a run, reports flowing between them
    src_en = 1;
    n_drained = 0;
    cut_req = 1;
    wait_drained();
    want_q.push_back(cut_frames_q[$]);
    repeat ($urandom_range(5, 60)) @(posedge clk);
    realign_cutoff(0);
    flip();
    repeat ($urandom_range(1, 60)) @(posedge clk);
    realign_cutoff(1);
    want_q.push_back(cut_frames_q[$]);
    if (n_drop != 1) fail($sformatf("%0d drops after the second cutoff in a run, expected 1", n_drop));
    flip();
    repeat (30) @(posedge clk);
    src_en = 0;
    n_drained = 0;
    end_run_kept();
    wait_drained();

    // a cutoff in the cycle of dba_done starts the kept one and is kept
    repeat (10) @(posedge clk);
    realign_cutoff(0);
    want_q.push_back(cut_frames_q[$]);
    flip();
    repeat (10) @(posedge clk);
    n_drained = 0;
    frame_steps += 1;
    cut_req = 1;
    done_req = 1;
    dba_done_next = 1;
    repeat (3) @(posedge clk);
    want_q.push_back(cut_frames_q[$]);
    finish_kept();

    // two cutoffs during a drain that slow context ops make long
    ctx_pct = 2;
    src_mode = 1;
    src_en = 1;
    repeat (300) @(posedge clk);
    src_en = 0;
    n_drained = 0;
    cut_req = 1;
    held = 1;
    repeat (3) @(posedge clk);
    want_q.push_back(cut_frames_q[$]);
    realign_cutoff(0);
    realign_cutoff(1);
    want_q.push_back(cut_frames_q[$]);
    flip();
    if (n_drained != 0) fail("drain ended before the cutoffs it was to keep and the flip");
    ctx_pct = 85;
    src_mode = 0;
    finish_kept();

    drops = n_drop;
    if (drops != 2) fail($sformatf("%0d drops, expected 2", drops));
    if (n_cut_at_done != 1) fail("no cutoff in the cycle of dba_done");
    if (run_frames_q.size() != want_q.size())
      fail($sformatf("%0d runs, expected %0d", run_frames_q.size(), want_q.size()));
    foreach (want_q[i]) begin
      if (i < run_frames_q.size() && run_frames_q[i] != want_q[i])
        fail($sformatf("run %0d of frame %0d, expected %0d", i, run_frames_q[i], want_q[i]));
    end
    bank_cover("rpt_drop");
    $display("PASS rpt_drop");
    $finish;
  endtask

  // A run with no report traffic, then the next frame
  task automatic quiet_run();
    n_drained = 0;
    cut_req   = 1;
    while (n_drained == 0) @(posedge clk);
    repeat (3) @(posedge clk);
    end_run();
  endtask

  task automatic swap_now();
    int unsigned swaps = n_swaps;
    swap_cyc = cyc + 2;
    while (n_swaps == swaps) @(posedge clk);
    repeat (2) @(posedge clk);
  endtask

  // A beat of allocation a on ONU onu, with the frame tag of two frames before
  function automatic logic [63:0] directed_beat(int a, int onu);
    logic [63:0] b = '0;
    b[9:0]   = 10'(a);
    b[23:16] = 8'(onu);
    b[26:24] = tb_frame[2:0] - 3'd2;
    b[55:32] = 24'd100000;
    return b;
  endfunction

  // History entries marked by the op of allocation a, taken since index from
  task automatic op_use(int a, int from, output logic [2:0] marks);
    for (int i = from; i < op_seen_q.size(); i++) begin
      if (op_seen_q[i][`PK_ALLOC_W+63:64] == `PK_ALLOC_W'(a)) begin
        marks = op_seen_q[i][50:48];
        return;
      end
    end
    fail($sformatf("no op for allocation %0d", a));
  endtask

  // Two swaps. The first keeps allocation 1 (ONU 5), moves allocation 2 from ONU 6 to ONU 9
  // and moves the block of ONU 7, which holds allocation 3. The second moves allocation 1 to
  // ONU 8 and keeps allocation 2. Here the swap steps the frame once more, so a report in the
  // swap frame with the tag of two frames before finds two entries of runs before the swap.
  // Only these changes may touch allocations 1 to 3 and the blocks of ONUs 5 to 9, so each
  // dropped history has exactly one cause.
  task automatic keep_case();
    int from;
    logic [2:0] hist1, hist2, hist3;
    src_en = 0;
    quiesce();
    gnt_pct = 100;
    ctx_pct = 100;
    active_q.push_back('1);
    for (int a = 1; a <= 3; a++) pinned[a] = 1'b1;
    pinned_block[9:5] = '1;
    sla[bank][1][127] = 1'b1;
    sla[bank][1][103:96] = 8'd5;
    sla[bank][2][127] = 1'b1;
    sla[bank][2][103:96] = 8'd6;
    sla[bank][3][127] = 1'b1;
    sla[bank][3][103:96] = 8'd7;
    prepare_swap(bank);
    sla[!bank][2][103:96] = 8'd9;
    keep_next[2] = 1'b0;
    moved_wq.push_back({!bank, 10'd2, 1'b1});
    block_next[7] = 1'b1;
    repeat (3) quiet_run();
    swap_now();

    from = op_seen_q.size();
    beat_q.push_back(directed_beat(1, 5));
    beat_q.push_back(directed_beat(2, 9));
    beat_q.push_back(directed_beat(3, 7));
    quiesce();
    op_use(1, from, hist1);
    op_use(2, from, hist2);
    op_use(3, from, hist3);
    if ($countones(hist1) != 2 || hist2 != 3'b000 || hist3 != 3'b000)
      fail($sformatf(
           "first swap: entries used %b %b %b, expected two, none, none", hist1, hist2, hist3));

    prepare_swap(bank);
    sla[!bank][1][103:96] = 8'd8;
    keep_next[1] = 1'b0;
    moved_wq.push_back({!bank, 10'd1, 1'b1});
    repeat (2) quiet_run();
    swap_now();

    from = op_seen_q.size();
    beat_q.push_back(directed_beat(1, 8));
    beat_q.push_back(directed_beat(2, 9));
    quiesce();
    op_use(1, from, hist1);
    op_use(2, from, hist2);
    if (hist1 != 3'b000 || $countones(hist2) != 2)
      fail($sformatf("second swap: entries used %b %b, expected none, two", hist1, hist2));
    if (n_hist_kept != 4) fail($sformatf("%0d entries kept over a swap, expected 4", n_hist_kept));

    // kept cutoffs and bank flips, the history no longer checked, and last a
    // cutoff kept across a flip with no cutoff at dba_done
    active_churn = 1;
    for (int phase = 0; phase < 6; phase++)
      kept_round($urandom_range(5, 100), $urandom_range(1, 100), phase, phase == 3);
    kept_round($urandom_range(5, 100), $urandom_range(1, 100), 3, 0);
    quiesce();
    bank_cover("rpt_keep");
    $display("PASS rpt_keep");
    $finish;
  endtask

  initial begin
    int unsigned seed, t0, nfill;
    string test_name;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "rpt";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    foreach (n_cause[i]) n_cause[i] = 0;
    foreach (sla[0][i]) begin
      sla[0][i] = {$urandom, $urandom, $urandom, $urandom};
      sla[0][i][127] = (i < 64) ? ($urandom_range(0, 7) != 0) : 1'($urandom);
    end
    active_q.push_back(random_active());

    // reset, with both banks of moved bits cleared as pk_csr does
    for (int i = 0; i < 2 * `PK_NUM_ALLOC; i++) moved_wq.push_back({11'(i), 1'b0});
    for (int i = 0; i < `PK_NUM_ALLOC; i++) keep_last[i] = 1'b1;
    repeat (5) @(posedge clk);
    while (moved_wq.size() != 0) @(posedge clk);
    prepare_swap(1'b0);

    // no beat taken before sys_ready
    rst <= 1'b0;
    src_en = 1;
    repeat (40) @(posedge clk);
    if (n_sent != 0) fail("beats taken before sys_ready");
    if (!rpt_init_done) fail("rpt_init_done low after reset");
    sys_ready <= 1'b1;
    if (test_name == "rpt_keep") keep_case();
    if (test_name == "rpt_drop") begin
      run_frames_q.delete();
      drop_case();
    end

    // mixed traffic with random grants and context stalls
    for (int k = 0; k < 6; k++) begin
      src_en = 1;
      repeat (1500) @(posedge clk);
      quiesce();
      new_frame($urandom_range(1, 3));
    end

    // full rate: grants and context every cycle, one report per cycle
    quiesce();
    gnt_pct = 100;
    ctx_pct = 100;
    src_mode = 1;
    nfill = n_sent;
    src_en = 1;
    repeat (1000) @(posedge clk);
    src_en = 0;
    t0 = nfill;
    nfill = cyc;
    while (sent_q.size() != 0) @(posedge clk);
    if (n_sent - t0 < 990) fail($sformatf("only %0d beats taken at full rate", n_sent - t0));
    if (cyc - nfill > 12)
      fail($sformatf("reports still queued %0d cycles after the stream ended", cyc - nfill));
    quiesce();
    src_mode = 0;
    gnt_pct  = 60;
    ctx_pct  = 85;

    // cutoffs with the stream running, beats at the cutoff cycle included, and
    // after 12 rounds swaps in the stream, the drain and the run, and every
    // other round one with a kept cutoff
    active_churn = 1;
    for (int k = 0; k < 32; k++) begin
      // Declarations in this static block are set once, so each round draws
      // here. Rounds 19 and 31 keep a cutoff across a flip, the first with a
      // new cutoff at dba_done and the second without.
      int unsigned lead, hold;
      bit at_done;
      lead = $urandom_range(5, 300);
      hold = $urandom_range(1, 400);
      at_done = (k == 19) || (k != 31 && $urandom_range(0, 1) == 1);
      if (k % 3 == 0) src_mode = 1;
      if (k >= 12 && k % 2 == 1) begin
        kept_round(lead, hold, ((k - 13) / 2) % 6, at_done);
      end else begin
        if (k >= 12 && cyc >= swap_cyc) swap_cyc = cyc + 2 + $urandom_range(0, lead + hold + 40);
        run_cutoff(lead, hold);
      end
      src_mode = 0;
      if (k % 4 == 3) begin
        quiesce();
        new_frame(1);
      end
    end
    quiesce();

    // cutoff with nothing queued
    n_drained = 0;
    cut_req = 1;
    t0 = cyc;
    while (n_drained == 0) @(posedge clk);
    if (cyc - t0 > 30) fail("drain of an empty FIFO took too long");
    repeat (5) @(posedge clk);
    end_run();

    // full FIFO while held: exactly 512 beats taken, none lost
    n_drained = 0;
    cut_req   = 1;
    while (n_drained == 0) @(posedge clk);
    src_mode = 1;
    t0 = n_sent;
    src_en = 1;
    repeat (700) @(posedge clk);
    if (n_sent - t0 != 512)
      fail($sformatf("%0d beats taken into a held FIFO, expected 512", n_sent - t0));
    if (s_rpt_tready) fail("tready high with a full FIFO");
    src_en = 0;
    @(posedge clk);
    end_run();
    quiesce();
    src_mode = 0;

    if (n_at_cut < 3) fail($sformatf("only %0d beats taken in a cutoff cycle", n_at_cut));
    if (n_acc < 1000 || n_ops != n_acc) fail($sformatf("applied %0d ops %0d", n_acc, n_ops));
    if (n_hist_used < 100 || n_hist_aged < 100 || n_hist_dropped < 20 || n_hist_kept < 20)
      fail($sformatf(
           "history entries used %0d, aged %0d, dropped by a swap %0d and kept over one %0d",
           n_hist_used,
           n_hist_aged,
           n_hist_dropped,
           n_hist_kept
           ));
    if (n_swaps < 10) fail($sformatf("only %0d swaps", n_swaps));
    foreach (n_cause[i])
    if (n_cause[i] < 20) fail($sformatf("drop cause %0d seen %0d times", i, n_cause[i]));
    $display(
        "rpt: beats %0d, applied %0d, drops range %0d disabled %0d onu %0d inactive %0d rsvd %0d tag %0d",
        n_sent, n_acc, n_cause[0], n_cause[1], n_cause[2], n_cause[3], n_cause[4], n_cause[5]);
    $display(
        "rpt: history entries used %0d (%0d before a swap, %0d kept over one), aged %0d, dropped by a swap %0d, swaps %0d",
        n_hist_used, n_hist_old, n_hist_kept, n_hist_aged, n_hist_dropped, n_swaps);
    bank_cover("rpt");
    $display("PASS rpt");
    $finish;
  end

endmodule
