// Word and frame time base with flywheel, lock and time snapshot.
`include "pk_defs.vh"

module pk_tbase (
    input  wire                   clk,
    input  wire                   rst,
    input  wire                   frame_strobe,
    input  wire                   frame_strobe_lane,
    input  wire [ `PK_FCYC_W-1:0] cfg_cutoff,
    input  wire [ `PK_FCYC_W-1:0] cfg_cutoff_new,
    input  wire                   cfg_swap_wait,
    input  wire                   cfg_swap_wait_next,
    input  wire                   range_swap_busy,
    input  wire [ `PK_FCYC_W-1:0] cfg_deadline,
    input  wire                   snap_req,
    output wire [`PK_FRAME_W-1:0] tb_frame,
    output wire [ `PK_FCYC_W-1:0] tb_fcyc,
    output wire [            1:0] tb_mod3,
    output wire [  `PK_TAG_W-1:0] tb_l0_tag,
    output wire [ `PK_WORD_W-1:0] tb_l0_word,
    output wire                   tb_l1_valid,
    output wire [  `PK_TAG_W-1:0] tb_l1_tag,
    output wire [ `PK_WORD_W-1:0] tb_l1_word,
    output wire                   tb_realign,
    output wire                   tb_realign_lane,
    output wire [  `PK_TAG_W-1:0] tb_align_tag,
    output wire                   tb_realign_soon,
    output wire                   tb_realign_lane_soon,
    output wire [  `PK_TAG_W-1:0] tb_align_tag_soon,
    output wire                   tb_slip_soon,
    output wire                   tb_fly_two,
    output wire [  `PK_TAG_W-1:0] tb_fly_last_tag,
    output wire [ `PK_WORD_W-1:0] tb_fly_last_word,
    output wire                   tb_frame_start,
    output wire                   tb_sf_start,
    output wire                   tb_cutoff,
    output wire                   tb_cutoff_soon,
    output wire                   tb_cutoff_taken,
    output wire                   tb_deadline,
    output wire                   tb_locked,
    output wire                   tb_slip,
    output wire                   tb_missing,
    output wire [ `PK_WORD_W-1:0] tb_snap_word,
    output wire [ `PK_FCYC_W-1:0] tb_snap_fcyc
);

  localparam [`PK_WORD_W-1:0] WORD_LAST = `PK_FRAME_WORDS - 1;
  localparam [`PK_WORD_W-1:0] WORD_PENULT = `PK_FRAME_WORDS - 2;
  localparam [`PK_WORD_W-1:0] WORD_ONE = 1;
  localparam [`PK_WORD_W-1:0] WORD_TWO = 2;
  localparam [`PK_WORD_W-1:0] WORD_THREE = 3;
  localparam [`PK_WORD_W-1:0] WORD_FOUR = 4;
  localparam [`PK_FCYC_W-1:0] FCYC_ONE = 1;
  localparam [`PK_FCYC_W-1:0] FCYC_TWO = 2;
  localparam [`PK_FCYC_W-1:0] SWAP_HOLD = `PK_SWAP_HOLD;

  // FLYWHEEL STATE
  reg                   two_word_reg;  // cycle holds two word starts
  reg [ `PK_WORD_W-1:0] l0_word_reg;
  reg [  `PK_TAG_W-1:0] l0_tag_reg;
  reg [ `PK_WORD_W-1:0] l1_word_reg;
  reg [  `PK_TAG_W-1:0] l1_tag_reg;
  reg                   zero_l0_reg;  // word 0 in lane 0 of this cycle
  reg                   zero_l1_reg;  // word 0 in lane 1 of this cycle
  reg [ `PK_FCYC_W-1:0] fcyc_reg;
  reg [`PK_FRAME_W-1:0] frame_reg;
  reg [`PK_FRAME_W-1:0] frame_inc_reg;  // always frame_reg + 1
  reg [            1:0] mod3_reg;

  reg                   strobe_reg;
  reg                   strobe_lane_reg;
  reg                   zero_l0_prev_reg;  // word 0 in lane 0 of the last cycle
  reg                   zero_l1_prev_reg;  // word 0 in lane 1 of the last cycle

  reg                   aligned_reg;
  reg                   good_reg;  // one strobe in place since alignment
  reg                   locked_reg;

  reg [ `PK_WORD_W-1:0] snap_word_reg;
  reg [ `PK_FCYC_W-1:0] snap_fcyc_reg;

  reg                   two_word_next;
  reg [ `PK_WORD_W-1:0] l0_word_next;
  reg [  `PK_TAG_W-1:0] l0_tag_next;
  reg [ `PK_WORD_W-1:0] l1_word_next;
  reg [  `PK_TAG_W-1:0] l1_tag_next;
  reg                   zero_l0_next;
  reg                   zero_l1_next;
  reg [ `PK_FCYC_W-1:0] fcyc_next;
  reg [`PK_FRAME_W-1:0] frame_next;
  reg [`PK_FRAME_W-1:0] frame_inc_next;
  reg [            1:0] mod3_next;

  // STROBE INPUT
  always @(posedge clk) begin
    if (rst) begin
      strobe_reg      <= 1'b0;
      strobe_lane_reg <= 1'b0;
    end else begin
      strobe_reg      <= frame_strobe;
      strobe_lane_reg <= frame_strobe_lane;
    end
  end

  // STROBE CHECK
  // The strobe is judged one cycle late against the time published in its
  // own cycle, and a realign overrides the published time of the cycle after
  // the strobe.
  wire                   zero_now = zero_l0_reg | zero_l1_reg;
  wire                   zero_prev = zero_l0_prev_reg | zero_l1_prev_reg;
  wire                   strobe_expected = strobe_lane_reg ? zero_l1_prev_reg : zero_l0_prev_reg;
  wire                   in_place = strobe_reg & aligned_reg & strobe_expected;
  wire                   realign = strobe_reg & ~in_place;
  wire                   align_step = ~zero_prev;  // realign steps the frame number

  // Frame number after a realign: the strobe steps the number once, also
  // when the flywheel has stepped it in the strobe cycle or in this one.
  wire                   align_keep = zero_prev | zero_now;
  wire [`PK_FRAME_W-1:0] frame_plus2 = frame_reg + 32'd2;
  wire [`PK_FRAME_W-1:0] align_frame = align_keep ? frame_reg : frame_inc_reg;
  wire [`PK_FRAME_W-1:0] align_frame_inc = align_keep ? frame_inc_reg : frame_plus2;
  wire [            1:0] mod3_inc = (mod3_reg == 2'd2) ? 2'd0 : mod3_reg + 2'd1;
  wire [            1:0] align_mod3 = align_keep ? mod3_reg : mod3_inc;
  wire [  `PK_TAG_W-1:0] align_tag = align_frame[`PK_TAG_W-1:0];

  // FLYWHEEL STEP
  // Next words follow the last word of this cycle: one of them after a
  // two-word cycle, two after a one-word cycle.
  wire [ `PK_WORD_W-1:0] last_word = two_word_reg ? l1_word_reg : l0_word_reg;
  wire [  `PK_TAG_W-1:0] last_tag = two_word_reg ? l1_tag_reg : l0_tag_reg;
  wire                   last_is_max = (last_word == WORD_LAST);
  wire                   last_is_penult = (last_word == WORD_PENULT);
  wire [ `PK_WORD_W-1:0] last_plus1 = last_word + WORD_ONE;
  wire [ `PK_WORD_W-1:0] last_plus2 = last_word + WORD_TWO;
  wire [  `PK_TAG_W-1:0] last_tag_inc = last_tag + 3'd1;
  wire                   fly_zero = last_is_max | (~two_word_reg & last_is_penult);

  always @(*) begin
    if (realign) begin
      two_word_next  = 1'b1;
      l0_word_next   = strobe_lane_reg ? WORD_TWO : WORD_THREE;
      l0_tag_next    = align_tag;
      l1_word_next   = strobe_lane_reg ? WORD_THREE : WORD_FOUR;
      l1_tag_next    = align_tag;
      zero_l0_next   = 1'b0;
      zero_l1_next   = 1'b0;
      fcyc_next      = FCYC_TWO;
      frame_next     = align_frame;
      frame_inc_next = align_frame_inc;
      mod3_next      = align_mod3;
    end else begin
      two_word_next = ~two_word_reg;
      l0_word_next  = last_is_max ? {`PK_WORD_W{1'b0}} : last_plus1;
      l0_tag_next   = last_is_max ? last_tag_inc : last_tag;
      if (last_is_max) begin
        l1_word_next = WORD_ONE;
        l1_tag_next  = last_tag_inc;
      end else if (last_is_penult) begin
        l1_word_next = {`PK_WORD_W{1'b0}};
        l1_tag_next  = last_tag_inc;
      end else begin
        l1_word_next = last_plus2;
        l1_tag_next  = last_tag;
      end
      zero_l0_next = last_is_max;
      zero_l1_next = ~two_word_reg & last_is_penult;
      if (fly_zero) begin
        fcyc_next      = {`PK_FCYC_W{1'b0}};
        frame_next     = frame_inc_reg;
        frame_inc_next = frame_plus2;
        mod3_next      = mod3_inc;
      end else begin
        fcyc_next      = fcyc_reg + FCYC_ONE;
        frame_next     = frame_reg;
        frame_inc_next = frame_inc_reg;
        mod3_next      = mod3_reg;
      end
    end
  end

  // Reset leaves word 0 of frame 0 in lane 0 of the first cycle (phase A).
  always @(posedge clk) begin
    if (rst) begin
      two_word_reg     <= 1'b1;
      l0_word_reg      <= {`PK_WORD_W{1'b0}};
      l0_tag_reg       <= {`PK_TAG_W{1'b0}};
      l1_word_reg      <= WORD_ONE;
      l1_tag_reg       <= {`PK_TAG_W{1'b0}};
      zero_l0_reg      <= 1'b1;
      zero_l1_reg      <= 1'b0;
      zero_l0_prev_reg <= 1'b0;
      zero_l1_prev_reg <= 1'b0;
      fcyc_reg         <= {`PK_FCYC_W{1'b0}};
      frame_reg        <= {`PK_FRAME_W{1'b0}};
      frame_inc_reg    <= 32'd1;
      mod3_reg         <= 2'd0;
    end else begin
      two_word_reg     <= two_word_next;
      l0_word_reg      <= l0_word_next;
      l0_tag_reg       <= l0_tag_next;
      l1_word_reg      <= l1_word_next;
      l1_tag_reg       <= l1_tag_next;
      zero_l0_reg      <= zero_l0_next;
      zero_l1_reg      <= zero_l1_next;
      zero_l0_prev_reg <= zero_l0_reg & ~realign;
      zero_l1_prev_reg <= zero_l1_reg & ~realign;
      fcyc_reg         <= fcyc_next;
      frame_reg        <= frame_next;
      frame_inc_reg    <= frame_inc_next;
      mod3_reg         <= mod3_next;
    end
  end

  // LOCK
  always @(posedge clk) begin
    if (rst) begin
      aligned_reg <= 1'b0;
      good_reg    <= 1'b0;
      locked_reg  <= 1'b0;
    end else if (realign) begin
      aligned_reg <= 1'b1;
      good_reg    <= 1'b0;
      locked_reg  <= 1'b0;
    end else if (in_place) begin
      good_reg <= 1'b1;
      if (good_reg) locked_reg <= 1'b1;
    end
  end

  // PUBLISHED TIME
  // In the strobe cycle the flywheel time is published. A realign then
  // gives the one-word cycle after word 0 (word 1 after lane 1, word 2 after
  // lane 0) in place of the flywheel, and the counters follow it from the
  // next cycle.
  assign tb_frame = realign ? align_frame : frame_reg;
  assign tb_mod3 = realign ? align_mod3 : mod3_reg;
  assign tb_fcyc = realign ? FCYC_ONE : fcyc_reg;
  assign tb_l0_tag = realign ? align_tag : l0_tag_reg;
  assign tb_l0_word = realign ? (strobe_lane_reg ? WORD_ONE : WORD_TWO) : l0_word_reg;
  assign tb_l1_valid = ~realign & two_word_reg;
  assign tb_l1_tag = l1_tag_reg;
  assign tb_l1_word = l1_word_reg;

  // Flywheel time and realign terms apart, so a consumer can compare with
  // the flywheel and keep the realign to a final select.
  assign tb_realign = realign;
  assign tb_realign_lane = strobe_lane_reg;
  assign tb_align_tag = align_tag;
  assign tb_fly_two = two_word_reg;
  assign tb_fly_last_tag = last_tag;
  assign tb_fly_last_word = last_word;

  assign tb_frame_start = realign ? align_step : zero_now;
  assign tb_sf_start = tb_frame_start & (tb_frame[`PK_TAG_W-1:0] == {`PK_TAG_W{1'b0}});

  // TIMELINE PULSES
  wire deadline_match = (fcyc_reg == cfg_deadline);

  // A frame entered by a realign has no cycle 0, so a setting of 0 fires
  // with cycle 1 to keep one pulse per frame.
  wire deadline_early = (cfg_deadline == FCYC_ONE) |
      (align_step & (cfg_deadline == {`PK_FCYC_W{1'b0}}));

  assign tb_deadline = realign ? deadline_early : deadline_match;

  // CUTOFF
  // The cutoff fires in the first cycle of a frame at or past CUTOFF. A swap
  // changes CUTOFF in frame cycle 1, and a realign can skip frame cycle 0, so
  // an equal compare could miss a frame or fire twice in it.
  //
  // A swap is applied over many cycles: every unit takes the new tables, and
  // the range scan reads the new entry of every changed ONU into the update
  // queues. No cutoff may come before that, so no run plans a map on a swap
  // that is not yet applied. The hold has two parts:
  // - the swap hold, from the swap cycle until frame cycle SWAP_HOLD of the
  //   swap frame, counted on in cycles when a realign ends the swap frame
  //   earlier;
  // - range_swap_busy, registered, while pk_range has a changed ONU not yet
  //   read into the queues. It rises before the swap hold ends.
  reg cutoff_done_reg;  // cutoff taken in this frame
  reg [`PK_FCYC_W-1:0] hold_left_reg;  // held cycles left, this one included
  reg hold_on_reg;  // hold_left_reg is not zero
  reg range_busy_reg;  // range_swap_busy of the last cycle
  wire swap_cycle = tb_sf_start & cfg_swap_wait;
  wire cutoff_hold = swap_cycle | hold_on_reg | range_busy_reg;
  wire cutoff_open_fly = zero_now | ~cutoff_done_reg;
  wire cutoff_open_align = align_step | ~cutoff_done_reg;
  wire cutoff_fly = cutoff_open_fly & (fcyc_reg >= cfg_cutoff) & ~cutoff_hold;
  wire cutoff_early = cutoff_open_align & (cfg_cutoff <= FCYC_ONE) & ~cutoff_hold;
  wire cutoff_done_next = tb_cutoff | (cutoff_done_reg & ~tb_frame_start);

  // The swap cycle is frame cycle 0, or frame cycle 1 when a realign enters
  // the swap frame.
  wire [`PK_FCYC_W-1:0] hold_start = realign ? (SWAP_HOLD - FCYC_TWO) : (SWAP_HOLD - FCYC_ONE);
  wire [`PK_FCYC_W-1:0] hold_left_next = swap_cycle ? hold_start :
      (hold_on_reg ? (hold_left_reg - FCYC_ONE) : {`PK_FCYC_W{1'b0}});
  wire hold_on_next = swap_cycle | (hold_left_reg > FCYC_ONE);

  assign tb_cutoff = realign ? cutoff_early : cutoff_fly;
  assign tb_cutoff_taken = cutoff_done_reg & ~tb_frame_start;

  always @(posedge clk) begin
    if (rst) begin
      cutoff_done_reg <= 1'b0;
      hold_left_reg   <= {`PK_FCYC_W{1'b0}};
      hold_on_reg     <= 1'b0;
      range_busy_reg  <= 1'b0;
    end else begin
      cutoff_done_reg <= cutoff_done_next;
      hold_left_reg   <= hold_left_next;
      hold_on_reg     <= hold_on_next;
      range_busy_reg  <= range_swap_busy;
    end
  end

  // CUTOFF OF THE NEXT CYCLE
  // The same terms from the next state, registered, so a port can follow the
  // cutoff without the compare. Only the strobe input decides between the
  // flywheel and the realign case, in a final select.
  wire [`PK_FCYC_W-1:0] cutoff_next_value = swap_cycle ? cfg_cutoff_new : cfg_cutoff;
  wire aligned_next = realign | aligned_reg;
  wire zero_l0_prev_next = zero_l0_reg & ~realign;
  wire zero_l1_prev_next = zero_l1_reg & ~realign;
  wire zero_now_next = zero_l0_next | zero_l1_next;
  wire align_step_next = ~(zero_l0_prev_next | zero_l1_prev_next);
  wire align_keep_next = ~align_step_next | zero_now_next;
  wire [2:0] align_tag_next = align_keep_next ? frame_next[2:0] : frame_inc_next[2:0];
  wire hold_next = hold_on_next | range_swap_busy;

  wire fly_sf_next = zero_now_next & (frame_next[2:0] == 3'd0);
  wire fly_hold_next = (fly_sf_next & cfg_swap_wait_next) | hold_next;
  wire fly_cutoff_next = (zero_now_next | ~cutoff_done_next) & (fcyc_next >= cutoff_next_value) &
      ~fly_hold_next;

  wire align_sf_next = align_step_next & (align_tag_next == 3'd0);
  wire align_hold_next = (align_sf_next & cfg_swap_wait_next) | hold_next;
  wire align_cutoff_next = (align_step_next | ~cutoff_done_next) &
      (cutoff_next_value <= FCYC_ONE) & ~align_hold_next;

  wire in_place_next = aligned_next & (frame_strobe_lane ? zero_l1_prev_next : zero_l0_prev_next);
  wire realign_next = frame_strobe & ~in_place_next;

  reg cutoff_soon_reg;

  // Reset leaves frame cycle 0 with no cutoff taken for the first cycle.
  always @(posedge clk) begin
    if (rst) cutoff_soon_reg <= (cfg_cutoff == {`PK_FCYC_W{1'b0}});
    else cutoff_soon_reg <= realign_next ? align_cutoff_next : fly_cutoff_next;
  end

  assign tb_cutoff_soon = cutoff_soon_reg;

  // REALIGN OF THE NEXT CYCLE
  // The realign terms bypass the strobe register so that pk_brx can register
  // the strobes of a realign cycle. They must feed only a short select in
  // front of flops.
  assign tb_realign_soon = realign_next;
  assign tb_realign_lane_soon = frame_strobe_lane;
  assign tb_align_tag_soon = align_tag_next;
  assign tb_slip_soon = realign_next & aligned_next;

  // STATUS
  assign tb_locked = locked_reg;
  assign tb_slip = realign & aligned_reg;
  assign tb_missing = aligned_reg & zero_prev & ~strobe_reg;

  // SNAPSHOT
  always @(posedge clk) begin
    if (rst) begin
      snap_word_reg <= {`PK_WORD_W{1'b0}};
      snap_fcyc_reg <= {`PK_FCYC_W{1'b0}};
    end else if (snap_req) begin
      snap_word_reg <= tb_l0_word;
      snap_fcyc_reg <= tb_fcyc;
    end
  end

  assign tb_snap_word = snap_word_reg;
  assign tb_snap_fcyc = snap_fcyc_reg;

endmodule
