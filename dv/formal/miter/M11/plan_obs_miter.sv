`include "pk_defs.vh"

module plan_obs_miter #(
    parameter PIN_WAIT = 0
) (
    input wire                   clk,
    input wire                   rst,
    input wire                   start,
    input wire [           39:0] prof_ovh,
    input wire                   pin_valid,
    input wire [ `PK_WORD_W-1:0] pin_offset,
    input wire [`PK_GRANT_W-1:0] pin_words,
    input wire [`PK_ALLOC_W-1:0] pin_alloc,
    input wire [  `PK_ONU_W-1:0] pin_onu,
    input wire [ `PK_PROF_W-1:0] pin_prof,
    input wire                   pin_last,
    input wire                   qw_valid,
    input wire [ `PK_WORD_W-1:0] qw_start,
    input wire [`PK_GRANT_W-1:0] qw_words,
    input wire                   qw_last,
    input wire [  `PK_QWI_W-1:0] qw_info
);
  localparam [3:0] S_IDLE = 4'd0;

  // OUTPUTS OF BOTH COPIES
  wire                   gold_pin_ready;
  wire                   gold_qw_ready;
  wire                   gold_obs_push;
  wire [           74:0] gold_obs_data;
  wire                   gold_done;
  wire [ `PK_WORD_W-1:0] gold_free_words;
  wire [            5:0] gold_obstacles;
  wire [            5:0] gold_pinned;
  wire                   gold_ev_pin_drop;
  wire                   gold_kept_valid;
  wire [`PK_ALLOC_W-1:0] gold_kept_alloc;
  wire [`PK_GRANT_W-1:0] gold_kept_words;

  wire                   gate_pin_ready;
  wire                   gate_qw_ready;
  wire                   gate_obs_push;
  wire [           74:0] gate_obs_data;
  wire                   gate_done;
  wire [ `PK_WORD_W-1:0] gate_free_words;
  wire [            5:0] gate_obstacles;
  wire [            5:0] gate_pinned;
  wire                   gate_ev_pin_drop;
  wire                   gate_kept_valid;
  wire [`PK_ALLOC_W-1:0] gate_kept_alloc;
  wire [`PK_GRANT_W-1:0] gate_kept_words;

  pk_plan_obs #(
      .QW_MAX  (4),
      .PIN_WAIT(PIN_WAIT)
  ) gold (
      .*,
      .pin_ready  (gold_pin_ready),
      .qw_ready   (gold_qw_ready),
      .obs_push   (gold_obs_push),
      .obs_data   (gold_obs_data),
      .done       (gold_done),
      .free_words (gold_free_words),
      .obstacles  (gold_obstacles),
      .pinned     (gold_pinned),
      .ev_pin_drop(gold_ev_pin_drop),
      .kept_valid (gold_kept_valid),
      .kept_alloc (gold_kept_alloc),
      .kept_words (gold_kept_words)
  );

  pk_plan_obs_gate #(
      .QW_MAX  (4),
      .PIN_WAIT(PIN_WAIT)
  ) gate (
      .*,
      .pin_ready  (gate_pin_ready),
      .qw_ready   (gate_qw_ready),
      .obs_push   (gate_obs_push),
      .obs_data   (gate_obs_data),
      .done       (gate_done),
      .free_words (gate_free_words),
      .obstacles  (gate_obstacles),
      .pinned     (gate_pinned),
      .ev_pin_drop(gate_ev_pin_drop),
      .kept_valid (gate_kept_valid),
      .kept_alloc (gate_kept_alloc),
      .kept_words (gate_kept_words)
  );

  wire [136:0] gold_out = {
    gold_pin_ready,
    gold_qw_ready,
    gold_obs_push,
    gold_obs_data,
    gold_done,
    gold_free_words,
    gold_obstacles,
    gold_pinned,
    gold_ev_pin_drop,
    gold_kept_valid,
    gold_kept_alloc,
    gold_kept_words
  };
  wire [136:0] gate_out = {
    gate_pin_ready,
    gate_qw_ready,
    gate_obs_push,
    gate_obs_data,
    gate_done,
    gate_free_words,
    gate_obstacles,
    gate_pinned,
    gate_ev_pin_drop,
    gate_kept_valid,
    gate_kept_alloc,
    gate_kept_words
  };

  // STATE OF BOTH COPIES
  // Every register but used_reg. A register left out starts free in each copy
  // and is not asserted, which can make the proof fail but never pass.
  `define PLAN_OBS_STATE(copy) { \
    copy.obs_push_reg, copy.obs_data_reg, copy.done_reg, copy.free_words_reg, \
    copy.obstacles_reg, copy.pinned_reg, copy.ev_pin_drop_reg, copy.kept_valid_reg, \
    copy.kept_alloc_reg, copy.kept_words_reg, copy.state_reg, copy.wait_reg, copy.first_reg, \
    copy.qw_s_reg[0], copy.qw_s_reg[1], copy.qw_s_reg[2], copy.qw_s_reg[3], \
    copy.qw_e_reg[0], copy.qw_e_reg[1], copy.qw_e_reg[2], copy.qw_e_reg[3], \
    copy.qw_i_reg[0], copy.qw_i_reg[1], copy.qw_i_reg[2], copy.qw_i_reg[3], \
    copy.qw_count_reg, copy.qw_ptr_reg, copy.p_off_reg, copy.p_words_reg, copy.p_alloc_reg, \
    copy.p_onu_reg, copy.p_prof_reg, copy.p_last_reg, copy.p_len_reg, copy.p_end_reg, \
    copy.p_drop_reg }

  wire same_state = (`PLAN_OBS_STATE(gold) == `PLAN_OBS_STATE(gate));
  wire same_used = (gold.used_reg == gate.used_reg);

  // FIRST CYCLE
  // Both copies power up alike, and reset may come in any cycle.
  reg  first_reg = 1'b1;
  always @(posedge clk) first_reg <= 1'b0;

  // INVARIANT AND OUTPUTS
  // used_reg may differ only in S_IDLE, where nothing reads it and start
  // loads it in both copies.
  always @(*) begin
    if (first_reg) begin
      assume (same_state);
      assume (same_used);
    end
    assert (same_state);
    if (!same_used) assert (gold.state_reg == S_IDLE);
    assert (gold_out == gate_out);
  end

  `undef PLAN_OBS_STATE

endmodule
