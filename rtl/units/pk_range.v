// ONU state from the table modes, grant enables, windows and the EqD update queue.
`include "pk_defs.vh"

module pk_range (
    input  wire                   clk,
    input  wire                   rst,
    output wire                   range_init_done,
    input  wire [`PK_FRAME_W-1:0] tb_frame,
    input  wire                   tb_cutoff,
    input  wire                   tb_slip,
    input  wire [  `PK_TAG_W-1:0] tb_l0_tag,
    input  wire [ `PK_WORD_W-1:0] tb_l0_word,
    input  wire                   cfg_swap,
    input  wire [`PK_NUM_ONU-1:0] cfg_onu_changed,
    input  wire [  `PK_EQD_W-1:0] cfg_eqd_max,
    input  wire [           15:0] cfg_resp_time,
    input  wire [ `PK_WORD_W-1:0] cfg_qw_allow,
    input  wire [           15:0] cfg_disc_period,
    input  wire [ `PK_WORD_W-1:0] cfg_disc_spread,
    input  wire [            3:0] cfg_range_retry,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [  `PK_PRF_W-1:0] cfg_prof0,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                   disc_now,
    input  wire                   disc_log_pop,
    output wire [           21:0] disc_log_data,
    output wire                   disc_log_valid,
    output wire [            5:0] disc_log_level,
    output wire                   ev_disc_ovf,
    output wire                   ev_ranged,
    output wire                   ev_range_fail,
    output wire [  `PK_ONU_W-1:0] range_fail_onu,
    input  wire                   phy_meas_valid,
    input  wire [ `PK_WORD_W-1:0] phy_meas_word,
    input  wire [            4:0] phy_meas_bit,
    output wire                   qw_valid,
    input  wire                   qw_ready,
    output wire [ `PK_WORD_W-1:0] qw_start,
    output wire [`PK_GRANT_W-1:0] qw_words,
    output wire                   qw_last,
    output wire [  `PK_QWI_W-1:0] qw_info,
    input  wire                   mon_suspend_valid,
    input  wire [  `PK_ONU_W-1:0] mon_suspend_onu,
    input  wire                   mon_eqd_valid,
    output wire                   mon_eqd_ready,
    input  wire [  `PK_ONU_W-1:0] mon_eqd_onu,
    input  wire [  `PK_EQD_W-1:0] mon_eqd_value,
    output wire                   eqd_done_valid,
    output wire [  `PK_ONU_W-1:0] eqd_done_onu,
    output wire                   onu_rd_en,
    output wire [  `PK_ONU_W-1:0] onu_rd_addr,
    input  wire                   onu_rd_gnt,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                   onu_rd_valid,
    input  wire [           63:0] onu_rd_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                   ctx_op_valid,
    input  wire                   ctx_op_ready,
    output wire [  `PK_ONU_W-1:0] ctx_op_addr,
    output wire [   `PK_OP_W-1:0] ctx_op_code,
    output wire [           63:0] ctx_op_arg,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                   ctx_op_rvalid,
    input  wire [           63:0] ctx_op_rdata,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [`PK_NUM_ONU-1:0] onu_active,
    output wire [`PK_NUM_ONU-1:0] grant_en,
    output wire                   range_swap_busy,
    output wire                   eqd_valid,
    input  wire                   eqd_ready,
    output wire [  `PK_ONU_W-1:0] eqd_onu,
    output wire [  `PK_EQD_W-1:0] eqd_value,
    input  wire                   map_open,
    input  wire [  `PK_TAG_W-1:0] map_tag,
    input  wire                   done_valid,
    input  wire [  `PK_TAG_W-1:0] done_tag,
    input  wire                   done_aborted
);

  localparam N = `PK_NUM_ONU;
  localparam OW = `PK_ONU_W;
  localparam EW = `PK_EQD_W;
  localparam OPQ_DEPTH = 16;
  localparam OPQ_W = OW + `PK_OP_W + 3 + EW;  // ONU, code, state, EqD
  localparam SLOTS = 4;  // maps awaiting their done, by tag modulo 4
  localparam SLOT_LEN = `PK_MAX_EQD_UPD;

  // ONU STATE VECTORS
  reg  [  N-1:0] active_reg;
  reg  [  N-1:0] grant_en_reg;
  reg  [  N-1:0] changed_reg;  // swapped in and not yet read
  reg  [  N-1:0] hold_reg;  // swapped in and not yet applied
  reg  [  N-1:0] want_reg;  // update waiting to be sent
  reg  [  N-1:0] queued_reg;  // ONU number in the queue or the output buffer
  reg  [  N-1:0] pqueued_reg;  // same for the ranging queue
  reg  [  N-1:0] sent_reg;  // update out in a map, awaiting its done
  reg  [3*N-1:0] sent_tag_reg;  // tag of that map
  reg  [  N-1:0] mode_range_reg;  // table MODE is ranging
  reg  [  N-1:0] wait_reg;  // waiting for a ranging window
  reg  [  N-1:0] enter_reg;  // enters service when its update is delivered
  reg  [  N-1:0] ranged_reg;  // its update is a ranging result
  reg            init_done_reg;

  // TABLE READS
  reg            rd_req_reg;
  reg  [ OW-1:0] rd_addr_reg;
  reg  [ OW-1:0] scan_reg;
  reg            r1_valid_reg;
  reg            r2_valid_reg;
  reg            r3_valid_reg;
  reg  [ OW-1:0] r1_onu_reg;
  reg  [ OW-1:0] r2_onu_reg;
  reg  [ OW-1:0] r3_onu_reg;

  wire [    4:0] opq_count;
  wire [    5:0] ops_ahead = opq_count + r1_valid_reg + r2_valid_reg + r3_valid_reg + rd_req_reg;
  wire           rd_slot_free = !rd_req_reg || onu_rd_gnt;
  wire           scan_hit = changed_reg[scan_reg];
  wire           rd_load = rd_slot_free && scan_hit && (ops_ahead < 6'd8);
  wire           scan_step = rd_slot_free && (!scan_hit || rd_load);

  always @(posedge clk) begin
    if (rst) begin
      rd_req_reg   <= 1'b0;
      scan_reg     <= {OW{1'b0}};
      r1_valid_reg <= 1'b0;
      r2_valid_reg <= 1'b0;
      r3_valid_reg <= 1'b0;
    end else begin
      if (rd_load) rd_req_reg <= 1'b1;
      else if (onu_rd_gnt) rd_req_reg <= 1'b0;
      if (cfg_swap) scan_reg <= {OW{1'b0}};
      else if (scan_step) scan_reg <= scan_reg + 1'b1;
      r1_valid_reg <= rd_req_reg && onu_rd_gnt;
      r2_valid_reg <= r1_valid_reg;
      r3_valid_reg <= r2_valid_reg;
    end
    if (rd_load) rd_addr_reg <= scan_reg;
    r1_onu_reg <= rd_addr_reg;
    r2_onu_reg <= r1_onu_reg;
    r3_onu_reg <= r2_onu_reg;
  end

  assign onu_rd_en   = rd_req_reg;
  assign onu_rd_addr = rd_addr_reg;

  // NEW TABLE ENTRY
  wire [   1:0] new_mode = onu_rd_data[`PK_ONU_MODE];
  wire [EW-1:0] new_preset = onu_rd_data[`PK_ONU_PRESET];
  wire          resp = r3_valid_reg;
  wire [OW-1:0] resp_onu = r3_onu_reg;
  wire          resp_preset = resp && (new_mode == `PK_MODE_PRESET);
  wire          resp_range = resp && (new_mode == `PK_MODE_RANGE);

  reg  [   2:0] resp_state;
  always @(*) begin
    case (new_mode)
      `PK_MODE_RANGE:  resp_state = `PK_OST_UNRANGED;
      `PK_MODE_PRESET: resp_state = `PK_OST_EQD_PEND;
      default:         resp_state = `PK_OST_OFF;
    endcase
  end

  // WINDOWS
  wire          res_valid;
  wire          res_ready;
  wire          res_ok;
  wire [OW-1:0] res_onu;
  wire [EW-1:0] res_eqd;

  pk_range_win u_win (
      .clk            (clk),
      .rst            (rst),
      .tb_frame       (tb_frame),
      .tb_cutoff      (tb_cutoff),
      .tb_slip        (tb_slip),
      .tb_l0_tag      (tb_l0_tag),
      .tb_l0_word     (tb_l0_word),
      .cfg_eqd_max    (cfg_eqd_max),
      .cfg_resp_time  (cfg_resp_time),
      .cfg_qw_allow   (cfg_qw_allow),
      .cfg_disc_period(cfg_disc_period),
      .cfg_disc_spread(cfg_disc_spread),
      .cfg_range_retry(cfg_range_retry),
      .cfg_guard      (cfg_prof0[`PK_PRF_GUARD]),
      .cfg_preamble   (cfg_prof0[`PK_PRF_PREAMBLE]),
      .cfg_delim      (cfg_prof0[`PK_PRF_DELIM]),
      .disc_now       (disc_now),
      .cfg_swap       (cfg_swap),
      .cfg_onu_changed(cfg_onu_changed),
      .wait_vec       (wait_reg),
      .done_valid     (done_valid),
      .done_tag       (done_tag),
      .done_aborted   (done_aborted),
      .meas_valid     (phy_meas_valid),
      .meas_word      (phy_meas_word),
      .meas_bit       (phy_meas_bit),
      .qw_valid       (qw_valid),
      .qw_ready       (qw_ready),
      .qw_start       (qw_start),
      .qw_words       (qw_words),
      .qw_last        (qw_last),
      .qw_info        (qw_info),
      .res_valid      (res_valid),
      .res_ready      (res_ready),
      .res_ok         (res_ok),
      .res_onu        (res_onu),
      .res_eqd        (res_eqd),
      .ev_disc_ovf    (ev_disc_ovf),
      .disc_log_data  (disc_log_data),
      .disc_log_valid (disc_log_valid),
      .disc_log_level (disc_log_level),
      .disc_log_pop   (disc_log_pop)
  );

  // SUSPENSIONS
  // The monitor has no ready, so its requests wait here for a free op slot.
  wire          susp_valid;
  wire [OW-1:0] susp_onu;
  wire          susp_take;
  /* verilator lint_off UNUSEDSIGNAL */
  wire          susp_in_ready;
  wire [   4:0] susp_count;
  /* verilator lint_on UNUSEDSIGNAL */

  pk_fifo #(
      .DEPTH(16),
      .WIDTH(OW)
  ) u_susp (
      .clk      (clk),
      .rst      (rst),
      .in_valid (mon_suspend_valid),
      .in_data  (mon_suspend_onu),
      .in_ready (susp_in_ready),
      .out_valid(susp_valid),
      .out_data (susp_onu),
      .out_ready(susp_take),
      .count    (susp_count)
  );

  // EVENT SLOT
  // One event per cycle reaches the state vectors, the queues and the op FIFO:
  // a table response, then the done walk, then a ranging result, a suspension
  // and a drift correction.
  wire walk_hit;
  wire other_free = !resp && !walk_hit && (opq_count < 5'd11);
  wire res_take = other_free && res_valid;
  wire rng_ok = res_take && res_ok && wait_reg[res_onu];
  wire rng_fail = res_take && !res_ok && wait_reg[res_onu];
  assign res_ready = other_free;
  assign susp_take = other_free && !res_valid && susp_valid;
  wire mon_take = other_free && !res_valid && !susp_valid && mon_eqd_valid;
  assign mon_eqd_ready = other_free && !res_valid && !susp_valid;

  // EQD VALUES AND UPDATE QUEUES
  wire          val_wr_en = resp_preset || rng_ok || mon_take;
  wire [OW-1:0] val_wr_onu = resp ? resp_onu : (res_take ? res_onu : mon_eqd_onu);
  wire [EW-1:0] val_wr_data = resp ? new_preset : (res_take ? res_eqd : mon_eqd_value);
  wire          q_push;
  wire [OW-1:0] q_push_onu;
  wire          pq_push;
  wire [OW-1:0] pq_push_onu;
  /* verilator lint_off UNUSEDSIGNAL */
  wire          q_in_ready;  // watched by the checker
  wire          pq_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire          fetch_drop;
  wire          fetch_rng;
  wire [OW-1:0] fetch_onu;
  wire          head_leave;
  wire          head_sel;
  wire [OW-1:0] head_onu;
  wire          send;

  pk_range_upd u_upd (
      .clk        (clk),
      .rst        (rst),
      .val_wr_en  (val_wr_en),
      .val_wr_onu (val_wr_onu),
      .val_wr_data(val_wr_data),
      .q_push     (q_push),
      .q_push_onu (q_push_onu),
      .q_in_ready (q_in_ready),
      .pq_push    (pq_push),
      .pq_push_onu(pq_push_onu),
      .pq_in_ready(pq_in_ready),
      .want       (want_reg),
      .sendable   (want_reg & ~hold_reg),
      .fetch_drop (fetch_drop),
      .fetch_rng  (fetch_rng),
      .fetch_onu  (fetch_onu),
      .head_leave (head_leave),
      .head_sel   (head_sel),
      .head_onu   (head_onu),
      .send       (send),
      .map_open   (map_open),
      .eqd_valid  (eqd_valid),
      .eqd_ready  (eqd_ready),
      .eqd_onu    (eqd_onu),
      .eqd_value  (eqd_value)
  );

  // MAP RECORD OF SENT UPDATES
  reg  [                  1:0] map_slot_reg;
  reg  [          SLOTS*4-1:0] slot_count_reg;
  reg  [          SLOTS*3-1:0] slot_tag_reg;
  reg  [SLOTS*SLOT_LEN*OW-1:0] slot_onu_reg;

  wire [                  3:0] cur_count = slot_count_reg[map_slot_reg*4+:4];

  always @(posedge clk) begin
    if (rst) begin
      map_slot_reg   <= 2'd0;
      slot_count_reg <= {SLOTS * 4{1'b0}};
      slot_tag_reg   <= {SLOTS * 3{1'b0}};
    end else if (map_open) begin
      map_slot_reg                      <= map_tag[1:0];
      slot_count_reg[map_tag[1:0]*4+:4] <= 4'd0;
      slot_tag_reg[map_tag[1:0]*3+:3]   <= map_tag;
    end else if (send && (cur_count < SLOT_LEN)) begin
      slot_count_reg[map_slot_reg*4+:4] <= cur_count + 1'b1;
    end
    if (!map_open && send && (cur_count < SLOT_LEN)) begin
      slot_onu_reg[(map_slot_reg*SLOT_LEN+cur_count[2:0])*OW+:OW] <= head_onu;
    end
  end

  // DONE WALK
  reg [SLOTS-1:0] done_pend_reg;
  reg [SLOTS-1:0] done_abort_reg;
  reg walk_reg;
  reg [1:0] walk_slot_reg;
  reg [3:0] walk_idx_reg;
  reg walk_abort_reg;

  wire [      1:0] pick_slot = done_pend_reg[0] ? 2'd0 :
      (done_pend_reg[1] ? 2'd1 : (done_pend_reg[2] ? 2'd2 : 2'd3));

  wire [OW-1:0] walk_onu = slot_onu_reg[(walk_slot_reg*SLOT_LEN+walk_idx_reg[2:0])*OW+:OW];
  wire [2:0] walk_tag = slot_tag_reg[walk_slot_reg*3+:3];
  wire walk_more = walk_idx_reg < slot_count_reg[walk_slot_reg*4+:4];
  wire walk_go = walk_reg && !resp && (opq_count < 5'd12);
  assign walk_hit = walk_go && walk_more && sent_reg[walk_onu] &&
      (sent_tag_reg[walk_onu*3+:3] == walk_tag);
  wire walk_serve = walk_hit && !walk_abort_reg && !want_reg[walk_onu];
  wire walk_requeue = walk_hit && walk_abort_reg && !want_reg[walk_onu];
  wire walk_enter = walk_serve && enter_reg[walk_onu];

  always @(posedge clk) begin
    if (rst) begin
      done_pend_reg  <= {SLOTS{1'b0}};
      done_abort_reg <= {SLOTS{1'b0}};
      walk_reg       <= 1'b0;
      walk_slot_reg  <= 2'd0;
      walk_idx_reg   <= 4'd0;
      walk_abort_reg <= 1'b0;
    end else begin
      if (!walk_reg && (done_pend_reg != {SLOTS{1'b0}})) begin
        walk_reg                 <= 1'b1;
        walk_slot_reg            <= pick_slot;
        walk_idx_reg             <= 4'd0;
        walk_abort_reg           <= done_abort_reg[pick_slot];
        done_pend_reg[pick_slot] <= 1'b0;
      end else if (walk_go) begin
        if (walk_more) walk_idx_reg <= walk_idx_reg + 1'b1;
        else walk_reg <= 1'b0;
      end
      if (done_valid && (slot_tag_reg[done_tag[1:0]*3+:3] == done_tag)) begin
        done_pend_reg[done_tag[1:0]]  <= 1'b1;
        done_abort_reg[done_tag[1:0]] <= done_aborted;
      end
    end
  end

  // DELIVERED UPDATES TO THE MONITOR
  // Each waits for the frame it applies from.
  wire        dn_valid;
  wire [10:0] dn_data;
  wire        dn_begun = (tb_frame[`PK_TAG_W-1:0] - dn_data[2:0]) < 3'd4;
  /* verilator lint_off UNUSEDSIGNAL */
  wire        dn_in_ready;
  wire [ 5:0] dn_count;
  /* verilator lint_on UNUSEDSIGNAL */

  pk_fifo #(
      .DEPTH(32),
      .WIDTH(OW + 3)
  ) u_done (
      .clk      (clk),
      .rst      (rst),
      .in_valid (walk_serve),
      .in_data  ({walk_onu, walk_tag}),
      .in_ready (dn_in_ready),
      .out_valid(dn_valid),
      .out_data (dn_data),
      .out_ready(dn_begun),
      .count    (dn_count)
  );

  assign eqd_done_valid = dn_valid && dn_begun;
  assign eqd_done_onu   = dn_data[10:3];

  // QUEUE PUSH
  wire n_leaving_resp = (head_leave && !head_sel && (head_onu == resp_onu)) ||
      (fetch_drop && !fetch_rng && (fetch_onu == resp_onu));
  wire n_leaving_walk = (head_leave && !head_sel && (head_onu == walk_onu)) ||
      (fetch_drop && !fetch_rng && (fetch_onu == walk_onu));
  wire n_leaving_mon = (head_leave && !head_sel && (head_onu == mon_eqd_onu)) ||
      (fetch_drop && !fetch_rng && (fetch_onu == mon_eqd_onu));
  wire p_leaving_res = (head_leave && head_sel && (head_onu == res_onu)) ||
      (fetch_drop && fetch_rng && (fetch_onu == res_onu));
  wire p_leaving_walk = (head_leave && head_sel && (head_onu == walk_onu)) ||
      (fetch_drop && fetch_rng && (fetch_onu == walk_onu));

  wire resp_push = resp_preset && (!queued_reg[resp_onu] || n_leaving_resp);
  wire walk_push = walk_requeue && !ranged_reg[walk_onu] &&
      (!queued_reg[walk_onu] || n_leaving_walk);
  wire mon_push = mon_take && (!queued_reg[mon_eqd_onu] || n_leaving_mon);
  wire rng_push = rng_ok && (!pqueued_reg[res_onu] || p_leaving_res);
  wire walk_ppush = walk_requeue && ranged_reg[walk_onu] &&
      (!pqueued_reg[walk_onu] || p_leaving_walk);

  assign q_push      = resp_push || walk_push || mon_push;
  assign q_push_onu  = resp_push ? resp_onu : (walk_push ? walk_onu : mon_eqd_onu);
  assign pq_push     = rng_push || walk_ppush;
  assign pq_push_onu = rng_push ? res_onu : walk_onu;

  // STATE UPDATES
  // Statement order sets the winner when two events meet on one ONU. The swap
  // comes last because it cancels whatever the others started, except want.
  //
  // A changed ONU is held instead until its new entry is read, so that a
  // queued update keeps its place in the queue, the fetch and the buffers. A
  // held entry is neither sent nor dropped, and the read then either refreshes
  // its value in place or withdraws it.
  reg [  N-1:0] active_next;
  reg [  N-1:0] changed_next;
  reg [  N-1:0] hold_next;
  reg [  N-1:0] want_next;
  reg [  N-1:0] queued_next;
  reg [  N-1:0] pqueued_next;
  reg [  N-1:0] sent_next;
  reg [3*N-1:0] sent_tag_next;
  reg [  N-1:0] mode_range_next;
  reg [  N-1:0] wait_next;
  reg [  N-1:0] enter_next;
  reg [  N-1:0] ranged_next;

  always @(*) begin
    active_next     = active_reg;
    changed_next    = changed_reg;
    hold_next       = hold_reg;
    want_next       = want_reg;
    queued_next     = queued_reg;
    pqueued_next    = pqueued_reg;
    sent_next       = sent_reg;
    sent_tag_next   = sent_tag_reg;
    mode_range_next = mode_range_reg;
    wait_next       = wait_reg;
    enter_next      = enter_reg;
    ranged_next     = ranged_reg;

    if (rd_load) changed_next[scan_reg] = 1'b0;

    if (head_leave && !head_sel) queued_next[head_onu] = 1'b0;
    if (head_leave && head_sel) pqueued_next[head_onu] = 1'b0;
    if (fetch_drop && !fetch_rng) queued_next[fetch_onu] = 1'b0;
    if (fetch_drop && fetch_rng) pqueued_next[fetch_onu] = 1'b0;
    if (q_push) queued_next[q_push_onu] = 1'b1;
    if (pq_push) pqueued_next[pq_push_onu] = 1'b1;

    if (walk_hit) sent_next[walk_onu] = 1'b0;
    if (walk_enter) active_next[walk_onu] = 1'b1;
    if (walk_serve) begin
      enter_next[walk_onu]  = 1'b0;
      ranged_next[walk_onu] = 1'b0;
    end
    if (walk_requeue) want_next[walk_onu] = 1'b1;

    if (send) begin
      want_next[head_onu]          = 1'b0;
      sent_next[head_onu]          = 1'b1;
      sent_tag_next[head_onu*3+:3] = slot_tag_reg[map_slot_reg*3+:3];
    end

    if (resp) begin
      hold_next[resp_onu]       = 1'b0;
      want_next[resp_onu]       = resp_preset;
      mode_range_next[resp_onu] = resp_range;
      wait_next[resp_onu]       = resp_range;
      enter_next[resp_onu]      = resp_preset;
      ranged_next[resp_onu]     = 1'b0;
    end

    if (rng_ok) begin
      want_next[res_onu]   = 1'b1;
      wait_next[res_onu]   = 1'b0;
      enter_next[res_onu]  = 1'b1;
      ranged_next[res_onu] = 1'b1;
    end
    if (rng_fail) wait_next[res_onu] = 1'b0;

    if (susp_take) begin
      active_next[susp_onu] = 1'b0;
      enter_next[susp_onu]  = 1'b0;
      wait_next[susp_onu]   = mode_range_reg[susp_onu];
    end

    if (mon_take) want_next[mon_eqd_onu] = 1'b1;

    if (cfg_swap) begin
      changed_next    = changed_next | cfg_onu_changed;
      hold_next       = hold_next | cfg_onu_changed;
      active_next     = active_next & ~cfg_onu_changed;
      sent_next       = sent_next & ~cfg_onu_changed;
      mode_range_next = mode_range_next & ~cfg_onu_changed;
      wait_next       = wait_next & ~cfg_onu_changed;
      enter_next      = enter_next & ~cfg_onu_changed;
      ranged_next     = ranged_next & ~cfg_onu_changed;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      active_reg     <= {N{1'b0}};
      grant_en_reg   <= {N{1'b0}};
      changed_reg    <= {N{1'b0}};
      hold_reg       <= {N{1'b0}};
      want_reg       <= {N{1'b0}};
      queued_reg     <= {N{1'b0}};
      pqueued_reg    <= {N{1'b0}};
      sent_reg       <= {N{1'b0}};
      sent_tag_reg   <= {3 * N{1'b0}};
      mode_range_reg <= {N{1'b0}};
      wait_reg       <= {N{1'b0}};
      enter_reg      <= {N{1'b0}};
      ranged_reg     <= {N{1'b0}};
      init_done_reg  <= 1'b0;
    end else begin
      active_reg     <= active_next;
      changed_reg    <= changed_next;
      hold_reg       <= hold_next;
      want_reg       <= want_next;
      queued_reg     <= queued_next;
      pqueued_reg    <= pqueued_next;
      sent_reg       <= sent_next;
      sent_tag_reg   <= sent_tag_next;
      mode_range_reg <= mode_range_next;
      wait_reg       <= wait_next;
      enter_reg      <= enter_next;
      ranged_reg     <= ranged_next;
      init_done_reg  <= 1'b1;
      if (tb_cutoff) grant_en_reg <= active_reg;
    end
  end

  assign onu_active      = active_reg;
  assign grant_en        = grant_en_reg;
  assign range_init_done = init_done_reg;

  // SWAP IN PROGRESS
  // High from the cycle after cfg_swap until the scan has read the new entry
  // of every changed ONU into the update queues (no hold bit left). pk_tbase
  // holds the cutoff while it is high.
  reg swap_busy_reg;

  always @(posedge clk) begin
    if (rst) swap_busy_reg <= 1'b0;
    else swap_busy_reg <= cfg_swap || (|hold_reg);
  end

  assign range_swap_busy = swap_busy_reg;

  // EVENTS
  reg ranged_ev_reg;
  reg fail_ev_reg;
  reg [OW-1:0] fail_onu_reg;

  always @(posedge clk) begin
    if (rst) begin
      ranged_ev_reg <= 1'b0;
      fail_ev_reg   <= 1'b0;
      fail_onu_reg  <= {OW{1'b0}};
    end else begin
      ranged_ev_reg <= rng_ok;
      fail_ev_reg   <= rng_fail;
      if (rng_fail) fail_onu_reg <= res_onu;
    end
  end

  assign ev_ranged      = ranged_ev_reg;
  assign ev_range_fail  = fail_ev_reg;
  assign range_fail_onu = fail_onu_reg;

  // CONTEXT OPS
  wire op_push = resp || walk_enter || rng_ok || rng_fail || susp_take || mon_take;
  reg [OPQ_W-1:0] op_in;

  always @(*) begin
    if (resp) begin
      op_in = {resp_onu, (resp_preset ? `PK_OP_WRITE : `PK_OP_SET_STATE), resp_state, new_preset};
    end else if (walk_hit) begin
      op_in = {walk_onu, `PK_OP_SET_STATE, `PK_OST_SERVICE, {EW{1'b0}}};
    end else if (res_take) begin
      op_in = res_ok ? {res_onu, `PK_OP_WRITE, `PK_OST_EQD_PEND, res_eqd} :
          {res_onu, `PK_OP_SET_STATE, `PK_OST_FAILED, {EW{1'b0}}};
    end else if (susp_take) begin
      op_in = {susp_onu, `PK_OP_SET_STATE, `PK_OST_SUSPENDED, {EW{1'b0}}};
    end else begin
      op_in = {mon_eqd_onu, `PK_OP_SET_EQD, 3'd0, mon_eqd_value};
    end
  end

  wire [OPQ_W-1:0] op_out;
  /* verilator lint_off UNUSEDSIGNAL */
  wire opq_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  pk_fifo #(
      .DEPTH(OPQ_DEPTH),
      .WIDTH(OPQ_W)
  ) u_opq (
      .clk      (clk),
      .rst      (rst),
      .in_valid (op_push),
      .in_data  (op_in),
      .in_ready (opq_in_ready),
      .out_valid(ctx_op_valid),
      .out_data (op_out),
      .out_ready(ctx_op_ready),
      .count    (opq_count)
  );

  wire [2:0] op_state = op_out[EW+:3];
  wire [EW-1:0] op_eqd = op_out[EW-1:0];

  assign ctx_op_addr = op_out[OPQ_W-1-:OW];
  assign ctx_op_code = op_out[EW+3+:`PK_OP_W];

  // A preset entry is written whole, so the monitor fields start again from zero.
  reg [63:0] op_arg;

  always @(*) begin
    op_arg = 64'd0;
    if (ctx_op_code == `PK_OP_WRITE) begin
      op_arg[`PK_OCX_STATE] = op_state;
      op_arg[`PK_OCX_EQD]   = op_eqd;
    end else if (ctx_op_code == `PK_OP_SET_EQD) begin
      op_arg[EW-1:0] = op_eqd;
    end else begin
      op_arg[2:0] = op_state;
    end
  end

  assign ctx_op_arg = op_arg;

endmodule
