// Invariants of the time base, bound to pk_tbase.
module pk_tbase_chk (
    input logic        clk,
    input logic        rst,
    input logic        frame_strobe,
    input logic [31:0] tb_frame,
    input logic [16:0] tb_fcyc,
    input logic [ 1:0] tb_mod3,
    input logic [ 2:0] tb_l0_tag,
    input logic [16:0] tb_l0_word,
    input logic        tb_l1_valid,
    input logic [ 2:0] tb_l1_tag,
    input logic [16:0] tb_l1_word,
    input logic        tb_frame_start,
    input logic        tb_sf_start,
    input logic        tb_locked,
    input logic        tb_slip,
    input logic        tb_missing,
    input logic        tb_realign,
    input logic        tb_realign_lane,
    input logic        tb_cutoff,
    input logic        tb_cutoff_soon,
    input logic [31:0] frame_reg,
    input logic [31:0] frame_inc_reg
);

  localparam int FRAME_WORDS = 100000;
  localparam int FRAME_CYC_MAX = 66666;

  // Last word of the previous cycle and the two words that follow it
  logic [ 2:0] last_tag_q;
  logic [16:0] last_word_q;
  logic        primed_q;

  always_ff @(posedge clk) begin
    primed_q    <= !rst;
    last_tag_q  <= tb_l1_valid ? tb_l1_tag : tb_l0_tag;
    last_word_q <= tb_l1_valid ? tb_l1_word : tb_l0_word;
  end

  function automatic logic [19:0] step(input logic [2:0] tag, input logic [16:0] word,
                                       input int count);
    int sum;
    sum = int'(word) + count;
    if (sum >= FRAME_WORDS) step = {tag + 3'd1, 17'(sum - FRAME_WORDS)};
    else step = {tag, 17'(sum)};
  endfunction

  // WORD RANGE
  a_l0_range :
  assert property (@(posedge clk) disable iff (rst) tb_l0_word < FRAME_WORDS);
  a_l1_range :
  assert property (@(posedge clk) disable iff (rst) tb_l1_valid |-> tb_l1_word < FRAME_WORDS);
  a_fcyc_range :
  assert property (@(posedge clk) disable iff (rst) tb_fcyc <= FRAME_CYC_MAX);

  // LANES
  a_l1_follows_l0 :
  assert property (@(posedge clk) disable iff (rst) tb_l1_valid |-> {tb_l1_tag, tb_l1_word} == step(
      tb_l0_tag, tb_l0_word, 1
  ));
  a_l1_tag_is_frame :
  assert property (@(posedge clk) disable iff (rst) tb_l1_valid |-> tb_l1_tag == tb_frame[2:0]);
  a_alternate :
  assert property (@(posedge clk) disable iff (rst)
      primed_q && !tb_realign |-> tb_l1_valid != $past(
      tb_l1_valid
  ));
  a_continuous :
  assert property (@(posedge clk) disable iff (rst)
      primed_q && !tb_realign |-> {tb_l0_tag, tb_l0_word} == step(
      last_tag_q, last_word_q, 1
  ));

  // REALIGN
  // A realign comes one cycle after its strobe and publishes the one-word
  // cycle that follows word 0.
  a_realign_after_strobe :
  assert property (@(posedge clk) disable iff (rst) tb_realign |-> primed_q && $past(frame_strobe));
  a_realign_time :
  assert property (@(posedge clk) disable iff (rst)
      tb_realign |-> !tb_l1_valid && tb_fcyc == 17'd1 && tb_l0_tag == tb_frame[2:0] &&
      tb_l0_word == (tb_realign_lane ? 17'd1 : 17'd2));

  // FRAME START
  a_start_at_cycle0 :
  assert property (@(posedge clk) disable iff (rst)
      !tb_realign |-> tb_frame_start == (tb_fcyc == 17'd0));
  a_start_holds_word0 :
  assert property (@(posedge clk) disable iff (rst)
      tb_frame_start && !tb_realign |-> tb_l0_word == 17'd0 || (tb_l1_valid && tb_l1_word == 17'd0));
  a_word0_is_start :
  assert property (@(posedge clk) disable iff (rst)
      tb_l0_word == 17'd0 || (tb_l1_valid && tb_l1_word == 17'd0) |-> tb_frame_start);
  a_frame_steps :
  assert property (@(posedge clk) disable iff (rst)
      primed_q |-> tb_frame == (tb_frame_start ? $past(
      tb_frame
  ) + 32'd1 : $past(
      tb_frame
  )));
  a_mod3_steps :
  assert property (@(posedge clk) disable iff (rst)
      primed_q && tb_frame_start |-> tb_mod3 == (($past(
      tb_mod3
  ) == 2'd2) ? 2'd0 : $past(
      tb_mod3
  ) + 2'd1));
  a_sf_start :
  assert property (@(posedge clk) disable iff (rst)
      tb_sf_start == (tb_frame_start && tb_frame[2:0] == 3'd0));
  a_frame_inc :
  assert property (@(posedge clk) disable iff (rst) frame_inc_reg == frame_reg + 32'd1);

  // CUTOFF
  // The registered prediction drives s_ntc_tready, so it must equal the cutoff in every cycle.
  a_cutoff_soon_exact :
  assert property (@(posedge clk) disable iff (rst) primed_q |-> tb_cutoff_soon == tb_cutoff);

  // STROBE EVENTS
  a_slip_missing_apart :
  assert property (@(posedge clk) disable iff (rst) !(tb_slip && tb_missing));
  a_slip_on_strobe :
  assert property (@(posedge clk) disable iff (rst) tb_slip |-> tb_realign);
  a_missing_no_strobe :
  assert property (@(posedge clk) disable iff (rst) tb_missing |-> primed_q && !$past(
      frame_strobe
  ) && $past(
      tb_frame_start
  ));
  a_lock_lost_by_slip :
  assert property (@(posedge clk) disable iff (rst) primed_q && $fell(
      tb_locked
  ) |-> $past(
      tb_slip
  ));


  // COVERAGE
  c_tb_slip :
  cover property (@(posedge clk) disable iff (rst) tb_slip);
  c_tb_missing :
  cover property (@(posedge clk) disable iff (rst) tb_missing);
  c_tb_realign_lane1 :
  cover property (@(posedge clk) disable iff (rst) tb_realign && tb_realign_lane);

endmodule

bind pk_tbase pk_tbase_chk u_pk_tbase_chk (
    .clk            (clk),
    .rst            (rst),
    .frame_strobe   (frame_strobe),
    .tb_frame       (tb_frame),
    .tb_fcyc        (tb_fcyc),
    .tb_mod3        (tb_mod3),
    .tb_l0_tag      (tb_l0_tag),
    .tb_l0_word     (tb_l0_word),
    .tb_l1_valid    (tb_l1_valid),
    .tb_l1_tag      (tb_l1_tag),
    .tb_l1_word     (tb_l1_word),
    .tb_frame_start (tb_frame_start),
    .tb_sf_start    (tb_sf_start),
    .tb_locked      (tb_locked),
    .tb_slip        (tb_slip),
    .tb_missing     (tb_missing),
    .tb_realign     (tb_realign),
    .tb_realign_lane(tb_realign_lane),
    .tb_cutoff      (tb_cutoff),
    .tb_cutoff_soon (tb_cutoff_soon),
    .frame_reg      (frame_reg),
    .frame_inc_reg  (frame_inc_reg)
);
