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

  // A frame from the one before the current to the next is settled: if it
  // is not in the ring by then, it never will be.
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
  wire               fifo_out_valid;
  wire [ENTRY_W-1:0] fifo_out_data;
  wire               fifo_in_ready;
  wire               head_load;

  pk_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(ENTRY_W)
  ) u_fifo (
      .clk      (clk),
      .rst      (rst | flush),
      .in_valid (push_valid),
      .in_data  (push_entry),
      .in_ready (fifo_in_ready),
      .out_valid(fifo_out_valid),
      .out_data (fifo_out_data),
      .out_ready(head_load),
      .count    (fifo_count)
  );

  // HEAD
  // An entry that hits stays in the head one more cycle, marked done, while
  // the next entry is compared straight from the FIFO. If a realign comes in
  // that cycle and the entry did not fire on its word, the entry is taken
  // back into a second slot, where it is compared with the new time until it
  // fires or is dropped as late.
  reg head_valid_reg;
  reg head_done_reg;  // head hit in the last cycle
  reg [ENTRY_W-1:0] head_reg;
  reg back_valid_reg;
  reg [ENTRY_W-1:0] back_reg;
  reg fire_reg;

  wire fired_now = realign & fire_reg;
  wire take_back = head_done_reg & realign & ~fire_reg;
  wire head_done = head_done_reg | fired_now;
  wire back_valid = back_valid_reg | take_back;

  wire [ENTRY_W-1:0] slot_entry[0:1];
  wire [1:0] slot_valid;

  assign slot_entry[0] = head_done ? fifo_out_data : head_reg;
  assign slot_entry[1] = back_valid_reg ? back_reg : head_reg;
  assign slot_valid = {back_valid, head_done ? fifo_out_valid : head_valid_reg};

  // SLOT COMPARES
  // Each slot is compared with the flywheel time and with both lanes of a
  // realigning strobe, and the strobe only selects among the results, to
  // keep the realign term off the compares. A realign cycle holds one word,
  // word 2 (lane 0 strobe) or word 1 (lane 1 strobe) of the new frame.
  wire [TIME_W-1:0] fly_time = {fly_tag, fly_word};
  wire [1:0] slot_l0;
  wire [1:0] slot_l1;
  wire [1:0] slot_late;

  genvar i;
  generate
    for (i = 0; i < 2; i = i + 1) begin : g_slot
      wire [`PK_TAG_W-1:0] tag = slot_entry[i][E_TAG+:`PK_TAG_W];
      wire [`PK_WORD_W-1:0] word = slot_entry[i][E_WORD+:`PK_WORD_W];
      wire [`PK_WORD_W-1:0] m1_word = slot_entry[i][E_M1+:`PK_WORD_W];
      wire [`PK_TAG_W-1:0] m1_tag = slot_entry[i][E_M1+`PK_WORD_W+:`PK_TAG_W];
      wire [`PK_WORD_W-1:0] m2_word = slot_entry[i][E_M2+:`PK_WORD_W];
      wire [`PK_TAG_W-1:0] m2_tag = slot_entry[i][E_M2+`PK_WORD_W+:`PK_TAG_W];

      wire fly_l0 = (slot_entry[i][E_M1+:TIME_W] == fly_time);
      wire fly_l1 = ~fly_two & (slot_entry[i][E_M2+:TIME_W] == fly_time);
      wire align_m1_tag = (m1_tag == align_tag);
      wire align_m2_tag = (m2_tag == align_tag);
      wire align_l0_lane0 = align_m1_tag & (m1_word == ALIGN_LAST_LANE0);
      wire align_l0_lane1 = align_m1_tag & (m1_word == ALIGN_LAST_LANE1);
      wire align_l1_lane0 = align_m2_tag & (m2_word == ALIGN_LAST_LANE0);
      wire align_l1_lane1 = align_m2_tag & (m2_word == ALIGN_LAST_LANE1);

      // Late when the strobe word is at or before the last word of this
      // cycle. Tags more than three frames behind or ahead count as behind.
      wire [`PK_TAG_W-1:0] late_rel = tag - fly_tag;
      wire fly_late = late_rel[2] | ((late_rel == 3'd0) & (word <= fly_word));
      wire [`PK_TAG_W-1:0] align_rel = tag - align_tag;
      wire align_behind = align_rel[2];
      wire align_now = (align_rel == 3'd0);
      wire align_late_lane0 = align_behind | (align_now & (word <= ALIGN_LAST_LANE0));
      wire align_late_lane1 = align_behind | (align_now & (word <= ALIGN_LAST_LANE1));

      assign slot_l0[i] = slot_valid[i] &
          (realign ? (realign_lane ? align_l0_lane1 : align_l0_lane0) : fly_l0);
      assign slot_l1[i] = slot_valid[i] &
          (realign ? (realign_lane ? align_l1_lane1 : align_l1_lane0) : fly_l1);
      assign slot_late[i] = slot_valid[i] &
          (realign ? (realign_lane ? align_late_lane1 : align_late_lane0) : fly_late);
    end
  endgenerate

  // The taken back entry is ahead of the others in time, so only a late one
  // can leave the next entry due beside it.
  wire back_hit = slot_l0[1] | slot_l1[1];
  wire hit = (slot_l0[0] | slot_l1[0]) & ~back_hit;
  wire hit_l1 = slot_l1[1] | (slot_l1[0] & ~back_hit);
  wire late = slot_late[0];

  // One late request per cycle, the taken back entry first. A late entry
  // still in the FIFO waits until it is the head.
  assign late_req = (back_valid ? slot_late[1] : late & ~head_done) & ~hold;

  wire late_drop = late_req & late_gnt;
  wire back_leave = back_hit | (back_valid & late_drop);
  wire pop = head_done | (~back_valid & late_drop);
  assign head_load = fifo_out_valid & (~head_valid_reg | pop);

  always @(posedge clk) begin
    if (rst || flush) head_valid_reg <= 1'b0;
    else if (head_load) head_valid_reg <= 1'b1;
    else if (pop) head_valid_reg <= 1'b0;
  end

  always @(posedge clk) begin
    if (rst || flush) head_done_reg <= 1'b0;
    else head_done_reg <= hit;
  end

  always @(posedge clk) begin
    if (head_load) head_reg <= fifo_out_data;
  end

  always @(posedge clk) begin
    if (rst || flush) back_valid_reg <= 1'b0;
    else back_valid_reg <= back_valid & ~back_leave;
  end

  always @(posedge clk) begin
    if (take_back) back_reg <= head_reg;
  end

  // FIRE
  // The strobes of the cycle after a realigning frame strobe are decided one
  // cycle ahead, from the frame strobe itself, so that they also come from a
  // flop. The front entry on the word of that cycle fires there in lane 0,
  // except at a slip.
  wire [`PK_TAG_W-1:0] front_tag = slot_entry[0][E_TAG+:`PK_TAG_W];
  wire [`PK_WORD_W-1:0] front_word = slot_entry[0][E_WORD+:`PK_WORD_W];
  wire soon_tag = (front_tag == align_tag_soon);
  wire soon_lane0 = soon_tag & (front_word == ALIGN_LAST_LANE0);
  wire soon_lane1 = soon_tag & (front_word == ALIGN_LAST_LANE1);
  wire soon_hit = slot_valid[0] & (realign_lane_soon ? soon_lane1 : soon_lane0);

  reg fire_lane_reg;
  reg [`PK_PROF_W-1:0] fire_profile_reg;

  wire fly_fire = (hit | back_hit) & ~hold;
  wire soon_fire = soon_hit & ~back_valid & ~late_drop & ~slip_soon & ~hold;
  wire fire_next = realign_soon ? soon_fire : fly_fire;
  wire [`PK_PROF_W-1:0] fire_profile_next = (back_hit & ~realign_soon) ?
      slot_entry[1][E_PROF+:`PK_PROF_W] : slot_entry[0][E_PROF+:`PK_PROF_W];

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

  wire unused_ok = fifo_in_ready;

endmodule
