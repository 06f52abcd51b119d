// Ring reader and time-ordered queue of one receiver strobe kind.
`include "pk_defs.vh"

module pk_brx_queue #(
    parameter DEPTH = 16
) (
    input  wire                  clk,
    input  wire                  rst,
    input  wire                  flush,
    input  wire                  hold,
    input  wire [ `PK_TAG_W-1:0] restart_tag,
    input  wire [ `PK_TAG_W-1:0] now_tag,
    input  wire [           7:0] slot_state,
    input  wire [          11:0] slot_tag,
    input  wire [          39:0] slot_bursts,
    output wire                  rd_req,
    output wire [           1:0] rd_slot,
    output wire [           8:0] rd_index,
    output wire [ `PK_TAG_W-1:0] rd_tag,
    input  wire                  rd_gnt,
    input  wire                  push_valid,
    input  wire                  push_skip,
    input  wire [          61:0] push_entry,
    input  wire [ `PK_TAG_W-1:0] fly_tag,
    input  wire [`PK_WORD_W-1:0] fly_word,
    input  wire                  fly_two,
    input  wire                  realign,
    input  wire                  realign_lane,
    input  wire [ `PK_TAG_W-1:0] align_tag,
    input  wire                  realign_soon,
    input  wire                  realign_lane_soon,
    input  wire [ `PK_TAG_W-1:0] align_tag_soon,
    input  wire                  slip_soon,
    output wire                  late_req,
    input  wire                  late_gnt,
    output wire                  fire,
    output wire                  fire_lane,
    output wire [`PK_PROF_W-1:0] fire_profile
);

  localparam [1:0] SLOT_DELIVERED = 2'd2;
  localparam [1:0] SLOT_DEAD = 2'd3;
  localparam [1:0] SLOT_PLANNED = 2'd1;
  localparam integer CW = $clog2(DEPTH + 1);
  localparam integer ENTRY_W = 62;

  // ENTRY FIELDS
  // Time of the strobe, then the same time less one and less two words, so
  // the fire compare needs no adder.
  localparam integer TIME_W = `PK_TAG_W + `PK_WORD_W;
  localparam integer E_WORD = 0;
  localparam integer E_TAG = 17;
  localparam integer E_M1 = 20;
  localparam integer E_M2 = 40;
  localparam integer E_PROF = 60;

  // Last word of a realign cycle by strobe lane
  localparam [`PK_WORD_W-1:0] ALIGN_LAST_LANE0 = 2;
  localparam [`PK_WORD_W-1:0] ALIGN_LAST_LANE1 = 1;

  // READER
  reg reading_reg;
  reg [`PK_TAG_W-1:0] frame_tag_reg;
  reg [9:0] index_reg;
  reg [9:0] count_reg;
  reg [2:0] inflight_reg;

  wire [1:0] seek_slot = frame_tag_reg[1:0];
  wire [1:0] seek_state = slot_state[2*seek_slot+:2];
  wire [`PK_TAG_W-1:0] seek_slot_tag = slot_tag[3*seek_slot+:3];
  wire [9:0] seek_bursts = slot_bursts[10*seek_slot+:10];
  wire seek_match = (seek_slot_tag == frame_tag_reg);
  wire [`PK_TAG_W-1:0] seek_rel = frame_tag_reg - now_tag;

  // A frame from the one before the current to the next is settled. pk_map opens
  // the map of a settled or gone frame dead, so one not planned by then never will be.
  wire seek_settled = (seek_rel == 3'd0) | (seek_rel == 3'd1) | (seek_rel == 3'd7);
  wire seek_gone = (seek_rel == 3'd4) | (seek_rel == 3'd5) | (seek_rel == 3'd6);
  wire seek_delivered = seek_match & (seek_state == SLOT_DELIVERED);
  wire seek_dead = seek_match & (seek_state == SLOT_DEAD);
  wire seek_planned = seek_match & (seek_state == SLOT_PLANNED);
  wire seek_open = ~reading_reg & seek_delivered & ~seek_gone & (seek_bursts != 10'd0);
  wire seek_skip = ~reading_reg & ~seek_open &
      (seek_delivered | seek_dead | seek_gone | (seek_settled & ~seek_planned));

  wire [CW-1:0] fifo_count;
  wire [CW+2:0] held = {3'd0, fifo_count} + {{CW{1'b0}}, inflight_reg};
  wire room = (held < DEPTH);
  wire index_last = (index_reg + 10'd1 == count_reg);

  assign rd_req   = reading_reg & room & ~flush;
  assign rd_slot  = frame_tag_reg[1:0];
  assign rd_index = index_reg[8:0];
  assign rd_tag   = frame_tag_reg;

  always @(posedge clk) begin
    if (rst || flush) begin
      reading_reg   <= 1'b0;
      frame_tag_reg <= rst ? {`PK_TAG_W{1'b0}} : restart_tag;
      index_reg     <= 10'd0;
      count_reg     <= 10'd0;
    end else if (seek_open) begin
      reading_reg <= 1'b1;
      index_reg   <= 10'd0;
      count_reg   <= seek_bursts;
    end else if (seek_skip) begin
      frame_tag_reg <= frame_tag_reg + 3'd1;
    end else if (rd_gnt) begin
      index_reg <= index_reg + 10'd1;
      if (index_last) begin
        reading_reg   <= 1'b0;
        frame_tag_reg <= frame_tag_reg + 3'd1;
      end
    end
  end

  wire retire = push_valid | push_skip;

  always @(posedge clk) begin
    if (rst || flush) inflight_reg <= 3'd0;
    else if (rd_gnt && !retire) inflight_reg <= inflight_reg + 3'd1;
    else if (retire && !rd_gnt) inflight_reg <= inflight_reg - 3'd1;
  end

  // QUEUE
  // A flop FIFO in time order. Besides the one pop a cycle into the head it
  // can drop several entries from its front at once, at the realign of a first
  // alignment. DEPTH is a power of two, so the pointers wrap by themselves.
  localparam integer PW = $clog2(DEPTH);

  reg [ENTRY_W-1:0] fifo_reg                                          [0:DEPTH-1];
  reg [     PW-1:0] fifo_wr_ptr_reg;
  reg [     PW-1:0] fifo_rd_ptr_reg;
  reg [     CW-1:0] fifo_count_reg;
  reg [  DEPTH-1:0] slot_valid_reg;  // slots that hold a queued entry

  assign fifo_count = fifo_count_reg;

  wire               fifo_in_ready = (fifo_count_reg != DEPTH[CW-1:0]);
  wire               fifo_out_valid = (fifo_count_reg != {CW{1'b0}});
  wire [ENTRY_W-1:0] fifo_out_data = fifo_reg[fifo_rd_ptr_reg];
  wire               fifo_push = push_valid & fifo_in_ready;
  wire               head_load;

  always @(posedge clk) begin
    if (fifo_push) fifo_reg[fifo_wr_ptr_reg] <= push_entry;
  end

  // HEAD
  // An entry that hits stays in the head one more cycle, marked done, while
  // the next entry is compared straight from the FIFO. A done head with no
  // valid entry in it only means that the front is the FIFO's.
  reg head_valid_reg;
  reg head_done_reg;  // front is the FIFO's, the head hit or was dropped
  reg [ENTRY_W-1:0] head_reg;

  wire [ENTRY_W-1:0] front_entry = head_done_reg ? fifo_out_data : head_reg;
  wire front_valid = head_done_reg ? fifo_out_valid : head_valid_reg;

  // FRONT COMPARES
  // The front is compared with the flywheel time and with both lanes of a
  // realigning strobe, and the strobe only selects among the results, to
  // keep the realign term off the compares. A realign cycle holds one word,
  // word 2 (lane 0 strobe) or word 1 (lane 1 strobe) of the new frame.
  wire [TIME_W-1:0] fly_time = {fly_tag, fly_word};

  wire [`PK_TAG_W-1:0] front_tag = front_entry[E_TAG+:`PK_TAG_W];
  wire [`PK_WORD_W-1:0] front_word = front_entry[E_WORD+:`PK_WORD_W];
  wire [`PK_WORD_W-1:0] m1_word = front_entry[E_M1+:`PK_WORD_W];
  wire [`PK_TAG_W-1:0] m1_tag = front_entry[E_M1+`PK_WORD_W+:`PK_TAG_W];
  wire [`PK_WORD_W-1:0] m2_word = front_entry[E_M2+:`PK_WORD_W];
  wire [`PK_TAG_W-1:0] m2_tag = front_entry[E_M2+`PK_WORD_W+:`PK_TAG_W];

  wire fly_l0 = (front_entry[E_M1+:TIME_W] == fly_time);
  wire fly_l1 = ~fly_two & (front_entry[E_M2+:TIME_W] == fly_time);
  wire align_m1_tag = (m1_tag == align_tag);
  wire align_m2_tag = (m2_tag == align_tag);
  wire align_l0_lane0 = align_m1_tag & (m1_word == ALIGN_LAST_LANE0);
  wire align_l0_lane1 = align_m1_tag & (m1_word == ALIGN_LAST_LANE1);
  wire align_l1_lane0 = align_m2_tag & (m2_word == ALIGN_LAST_LANE0);
  wire align_l1_lane1 = align_m2_tag & (m2_word == ALIGN_LAST_LANE1);

  // Late when the strobe word is at or before the last word of this cycle.
  // Tags more than three frames behind or ahead count as behind.
  wire [`PK_TAG_W-1:0] late_rel = front_tag - fly_tag;
  wire fly_late = late_rel[2] | ((late_rel == 3'd0) & (front_word <= fly_word));
  wire [`PK_TAG_W-1:0] align_rel = front_tag - align_tag;
  wire align_behind = align_rel[2];
  wire align_now = (align_rel == 3'd0);
  wire align_late_lane0 = align_behind | (align_now & (front_word <= ALIGN_LAST_LANE0));
  wire align_late_lane1 = align_behind | (align_now & (front_word <= ALIGN_LAST_LANE1));

  wire hit_l0 = front_valid & (realign ? (realign_lane ? align_l0_lane1 : align_l0_lane0) : fly_l0);
  wire hit_l1 = front_valid & (realign ? (realign_lane ? align_l1_lane1 : align_l1_lane0) : fly_l1);
  wire late = front_valid &
      (realign ? (realign_lane ? align_late_lane1 : align_late_lane0) : fly_late);
  wire hit = hit_l0 | hit_l1;

  // LATE DROPS
  // A late head is dropped at once, and the entries passed at a realign all
  // at once, so that no entry behind them waits for the count. Their count
  // for BRX_LATE waits instead, and pk_brx grants one queue a cycle. A late
  // entry still in the FIFO behind a head that has fired waits until it is
  // the head.
  localparam integer LW = CW + 1;

  reg [LW-1:0] late_wait_reg;

  wire late_drop = late & ~head_done_reg & ~hold;
  assign late_req = (late_wait_reg != {LW{1'b0}}) & ~hold;

  wire pop = head_done_reg | late_drop;
  assign head_load = fifo_out_valid & (~head_valid_reg | pop);

  // REALIGN SCAN
  // In the strobe cycle of a first alignment every queued entry is compared
  // with the word of the realign cycle in both lanes, with the frame tag that
  // the realign gives. The entries that time has passed, and the one on that
  // word, are a front run of the queue, because the queue is in time order.
  // They all leave at the realign: the one on the word fires there, in lane 0,
  // and the passed ones count as late. The lane and the realign term only
  // select among the results in front of the flops.
  wire               head_live = head_valid_reg & ~head_done_reg & ~late_drop;
  wire [  DEPTH-1:0] rd_onehot;
  wire [  DEPTH-1:0] wr_onehot;
  wire [  DEPTH-1:0] slot_queued = slot_valid_reg;
  wire [  DEPTH-1:0] slot_pass_lane0;
  wire [  DEPTH-1:0] slot_pass_lane1;
  wire [  DEPTH-1:0] slot_on_lane0;
  wire [  DEPTH-1:0] slot_on_lane1;
  wire [ENTRY_W-1:0] scan_entry                                               [0:DEPTH];
  wire [    DEPTH:0] scan_pass_lane0;
  wire [    DEPTH:0] scan_pass_lane1;
  wire [    DEPTH:0] scan_on_lane0;
  wire [    DEPTH:0] scan_on_lane1;

  // Entry DEPTH of the scan is the head.
  assign scan_entry[DEPTH] = head_reg;

  genvar i;
  generate
    for (i = 0; i <= DEPTH; i = i + 1) begin : g_scan
      if (i < DEPTH) begin : g_slot
        localparam [PW-1:0] SLOT = i;
        assign scan_entry[i] = fifo_reg[i];
        assign rd_onehot[i]  = (fifo_rd_ptr_reg == SLOT);
        assign wr_onehot[i]  = (fifo_wr_ptr_reg == SLOT);
      end
      wire [`PK_TAG_W-1:0] scan_rel = scan_entry[i][E_TAG+:`PK_TAG_W] - align_tag_soon;
      wire [`PK_WORD_W-1:0] scan_word = scan_entry[i][E_WORD+:`PK_WORD_W];
      wire scan_now = (scan_rel == 3'd0);
      assign scan_pass_lane0[i] = scan_rel[2] | (scan_now & (scan_word < ALIGN_LAST_LANE0));
      assign scan_pass_lane1[i] = scan_rel[2] | (scan_now & (scan_word < ALIGN_LAST_LANE1));
      assign scan_on_lane0[i]   = scan_now & (scan_word == ALIGN_LAST_LANE0);
      assign scan_on_lane1[i]   = scan_now & (scan_word == ALIGN_LAST_LANE1);
    end
  endgenerate

  assign slot_pass_lane0 = scan_pass_lane0[DEPTH-1:0] & slot_queued;
  assign slot_pass_lane1 = scan_pass_lane1[DEPTH-1:0] & slot_queued;
  assign slot_on_lane0   = scan_on_lane0[DEPTH-1:0] & slot_queued;
  assign slot_on_lane1   = scan_on_lane1[DEPTH-1:0] & slot_queued;

  wire head_on_lane0 = head_live & scan_on_lane0[DEPTH];
  wire head_on_lane1 = head_live & scan_on_lane1[DEPTH];
  wire head_pass_lane0 = head_live & scan_pass_lane0[DEPTH];
  wire head_pass_lane1 = head_live & scan_pass_lane1[DEPTH];

  // FIFO slots that leave, and the first one that stays: it follows a slot
  // that leaves, or it is the first slot when none leaves. Because the slots
  // that leave are a front run, it is the only such slot, so its index is an
  // OR of the indexes. With none staying the FIFO is left empty.
  wire [DEPTH-1:0] leave_lane0 = slot_pass_lane0 | slot_on_lane0;
  wire [DEPTH-1:0] leave_lane1 = slot_pass_lane1 | slot_on_lane1;
  wire [DEPTH-1:0] stay_lane0 = slot_queued & ~leave_lane0;
  wire [DEPTH-1:0] stay_lane1 = slot_queued & ~leave_lane1;
  wire [DEPTH-1:0] first_lane0 = stay_lane0 &
      (rd_onehot | {leave_lane0[DEPTH-2:0], leave_lane0[DEPTH-1]});
  wire [DEPTH-1:0] first_lane1 = stay_lane1 &
      (rd_onehot | {leave_lane1[DEPTH-2:0], leave_lane1[DEPTH-1]});
  wire [PW-1:0] first_index_lane0[0:DEPTH];
  wire [PW-1:0] first_index_lane1[0:DEPTH];

  assign first_index_lane0[0] = {PW{1'b0}};
  assign first_index_lane1[0] = {PW{1'b0}};

  generate
    for (i = 0; i < DEPTH; i = i + 1) begin : g_first
      localparam [PW-1:0] SLOT = i;
      assign first_index_lane0[i+1] = first_index_lane0[i] | ({PW{first_lane0[i]}} & SLOT);
      assign first_index_lane1[i+1] = first_index_lane1[i] | ({PW{first_lane1[i]}} & SLOT);
    end
  endgenerate

  // The entries that stay count from the first one to the write pointer,
  // which gives each slot its count, with this cycle's push, before the scan.
  wire [CW-1:0] stay_from[0:DEPTH-1];
  wire [CW-1:0] stay_count_acc_lane0[0:DEPTH];
  wire [CW-1:0] stay_count_acc_lane1[0:DEPTH];

  assign stay_count_acc_lane0[0] = {CW{1'b0}};
  assign stay_count_acc_lane1[0] = {CW{1'b0}};

  generate
    for (i = 0; i < DEPTH; i = i + 1) begin : g_stay
      localparam [PW-1:0] SLOT = i;
      wire [PW-1:0] diff = fifo_wr_ptr_reg - SLOT;
      assign stay_from[i] = {diff == {PW{1'b0}}, diff} + {{(CW - 1) {1'b0}}, fifo_push};
      assign stay_count_acc_lane0[i+1] = stay_count_acc_lane0[i] |
          ({CW{first_lane0[i]}} & stay_from[i]);
      assign stay_count_acc_lane1[i+1] = stay_count_acc_lane1[i] |
          ({CW{first_lane1[i]}} & stay_from[i]);
    end
  endgenerate

  wire stay_any_lane0 = |stay_lane0;
  wire stay_any_lane1 = |stay_lane1;
  wire [PW-1:0] rd_ptr_lane0 = stay_any_lane0 ? first_index_lane0[DEPTH] : fifo_wr_ptr_reg;
  wire [PW-1:0] rd_ptr_lane1 = stay_any_lane1 ? first_index_lane1[DEPTH] : fifo_wr_ptr_reg;
  wire [CW-1:0] stay_count_lane0 = stay_count_acc_lane0[DEPTH];
  wire [CW-1:0] stay_count_lane1 = stay_count_acc_lane1[DEPTH];

  // Passed entries of both slots and head, counted in the next cycle in a
  // balanced tree: node n adds nodes 2n + 1 and 2n + 2, and the FIFO slots
  // are the leaves DEPTH - 1 to 2 DEPTH - 2.
  wire [DEPTH:0] pass_mask_lane0 = {head_pass_lane0, slot_pass_lane0};
  wire [DEPTH:0] pass_mask_lane1 = {head_pass_lane1, slot_pass_lane1};
  reg [DEPTH:0] late_mask_reg;
  wire [CW-1:0] late_sum[0:2*DEPTH-2];

  generate
    for (i = 0; i < 2 * DEPTH - 1; i = i + 1) begin : g_count
      if (i < DEPTH - 1) begin : g_node
        assign late_sum[i] = late_sum[2*i+1] + late_sum[2*i+2];
      end else begin : g_leaf
        assign late_sum[i] = {{(CW - 1) {1'b0}}, late_mask_reg[i-(DEPTH-1)]};
      end
    end
  endgenerate

  wire [CW-1:0] late_add = late_sum[0] + {{(CW - 1) {1'b0}}, late_mask_reg[DEPTH]};

  // Per lane: whether any entry leaves, whether one is on the word, and its
  // profile.
  wire slot_on_any_lane0 = |slot_on_lane0;
  wire slot_on_any_lane1 = |slot_on_lane1;
  wire drop_lane0 = head_pass_lane0 | head_on_lane0 | (|leave_lane0);
  wire drop_lane1 = head_pass_lane1 | head_on_lane1 | (|leave_lane1);
  wire on_lane0 = head_on_lane0 | slot_on_any_lane0;
  wire on_lane1 = head_on_lane1 | slot_on_any_lane1;

  reg [`PK_PROF_W-1:0] on_profile_lane0;
  reg [`PK_PROF_W-1:0] on_profile_lane1;
  integer j;

  always @(*) begin
    on_profile_lane0 = head_on_lane0 ? head_reg[E_PROF+:`PK_PROF_W] : {`PK_PROF_W{1'b0}};
    on_profile_lane1 = head_on_lane1 ? head_reg[E_PROF+:`PK_PROF_W] : {`PK_PROF_W{1'b0}};
    for (j = 0; j < DEPTH; j = j + 1) begin
      on_profile_lane0 = on_profile_lane0 |
          ({`PK_PROF_W{slot_on_lane0[j]}} & fifo_reg[j][E_PROF+:`PK_PROF_W]);
      on_profile_lane1 = on_profile_lane1 |
          ({`PK_PROF_W{slot_on_lane1[j]}} & fifo_reg[j][E_PROF+:`PK_PROF_W]);
    end
  end

  // NEXT STATE
  // Each register that the realign changes gets its flywheel value and its
  // value for either lane, and the realign term picks one last. When entries
  // leave at the realign, the FIFO drops them and the head is left empty and
  // done, so the first entry left is compared from the FIFO.
  wire drop_scan = realign_soon & ~slip_soon & ~hold;
  wire drop_now = realign_lane_soon ? drop_lane1 : drop_lane0;
  wire drop = drop_scan & drop_now;

  wire [CW-1:0] count_fly = fifo_count_reg + {{(CW - 1) {1'b0}}, fifo_push} -
      {{(CW - 1) {1'b0}}, head_load};
  wire [CW-1:0] count_lane0 = stay_count_lane0 | {{(CW - 1) {1'b0}}, fifo_push & ~stay_any_lane0};
  wire [CW-1:0] count_lane1 = stay_count_lane1 | {{(CW - 1) {1'b0}}, fifo_push & ~stay_any_lane1};
  wire [PW-1:0] rd_ptr_fly = fifo_rd_ptr_reg + {{(PW - 1) {1'b0}}, head_load};
  wire [DEPTH-1:0] valid_push = {DEPTH{fifo_push}} & wr_onehot;
  wire [DEPTH-1:0] valid_fly = (slot_valid_reg & ~({DEPTH{head_load}} & rd_onehot)) | valid_push;
  wire [DEPTH-1:0] valid_lane0 = stay_lane0 | valid_push;
  wire [DEPTH-1:0] valid_lane1 = stay_lane1 | valid_push;

  always @(posedge clk) begin
    if (rst || flush) begin
      fifo_wr_ptr_reg <= {PW{1'b0}};
      fifo_rd_ptr_reg <= {PW{1'b0}};
      fifo_count_reg  <= {CW{1'b0}};
      slot_valid_reg  <= {DEPTH{1'b0}};
      head_valid_reg  <= 1'b0;
      head_done_reg   <= 1'b0;
    end else begin
      if (fifo_push) fifo_wr_ptr_reg <= fifo_wr_ptr_reg + {{(PW - 1) {1'b0}}, 1'b1};
      if (drop) begin
        fifo_rd_ptr_reg <= realign_lane_soon ? rd_ptr_lane1 : rd_ptr_lane0;
        fifo_count_reg  <= realign_lane_soon ? count_lane1 : count_lane0;
        slot_valid_reg  <= realign_lane_soon ? valid_lane1 : valid_lane0;
        head_valid_reg  <= 1'b0;
        head_done_reg   <= 1'b1;
      end else begin
        fifo_rd_ptr_reg <= rd_ptr_fly;
        fifo_count_reg  <= count_fly;
        slot_valid_reg  <= valid_fly;
        if (head_load) head_valid_reg <= 1'b1;
        else if (pop) head_valid_reg <= 1'b0;
        head_done_reg <= hit & ~drop_scan;
      end
    end
  end

  always @(posedge clk) begin
    if (head_load) head_reg <= fifo_out_data;
  end

  // The passed entries join the late count one cycle after the realign,
  // from a mask of the head and the FIFO slots. A late head adds one and a
  // grant takes one, last. The count is kept through a slip, because the
  // entries it counts were passed or late before it.
  wire late_take = late_gnt & late_req;
  wire [LW-1:0] late_base = late_wait_reg + {1'b0, late_add};
  wire [LW-1:0] late_base_up = late_base + {{(LW - 1) {1'b0}}, 1'b1};
  wire [LW-1:0] late_base_down = late_base - {{(LW - 1) {1'b0}}, 1'b1};

  always @(posedge clk) begin
    if (rst) begin
      late_mask_reg <= {(DEPTH + 1) {1'b0}};
      late_wait_reg <= {LW{1'b0}};
    end else begin
      late_mask_reg <= drop_scan ? (realign_lane_soon ? pass_mask_lane1 : pass_mask_lane0) :
          {(DEPTH + 1) {1'b0}};
      if (late_drop & ~late_take) late_wait_reg <= late_base_up;
      else if (late_take & ~late_drop) late_wait_reg <= late_base_down;
      else late_wait_reg <= late_base;
    end
  end

  // FIRE
  // The strobes of the cycle after a realigning frame strobe are decided one
  // cycle ahead, from the frame strobe itself, so that they also come from a
  // flop. The entry on the word of that cycle fires there in lane 0, except
  // at a slip.
  reg fire_reg;
  reg fire_lane_reg;
  reg [`PK_PROF_W-1:0] fire_profile_reg;

  wire fly_fire = hit & ~hold;
  wire soon_fire = (realign_lane_soon ? on_lane1 : on_lane0) & ~slip_soon & ~hold;
  wire fire_next = realign_soon ? soon_fire : fly_fire;
  wire [`PK_PROF_W-1:0] soon_profile = realign_lane_soon ? on_profile_lane1 : on_profile_lane0;
  wire [`PK_PROF_W-1:0] fire_profile_next = realign_soon ? soon_profile :
      front_entry[E_PROF+:`PK_PROF_W];

  always @(posedge clk) begin
    if (rst) begin
      fire_reg         <= 1'b0;
      fire_lane_reg    <= 1'b0;
      fire_profile_reg <= {`PK_PROF_W{1'b0}};
    end else begin
      fire_reg         <= fire_next;
      fire_lane_reg    <= ~realign_soon & hit_l1 & ~hold;
      fire_profile_reg <= fire_next ? fire_profile_next : {`PK_PROF_W{1'b0}};
    end
  end

  assign fire = fire_reg;
  assign fire_lane = fire_lane_reg;
  assign fire_profile = fire_profile_reg;

endmodule
