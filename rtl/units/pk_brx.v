// Burst receiver strobes read ahead from the frame ring.
`include "pk_defs.vh"

module pk_brx (
    input  wire                   clk,
    input  wire                   rst,
    input  wire [  `PK_TAG_W-1:0] tb_l0_tag,
    input  wire [ `PK_WORD_W-1:0] tb_l0_word,
    input  wire                   tb_l1_valid,
    input  wire [  `PK_TAG_W-1:0] tb_l1_tag,
    input  wire [ `PK_WORD_W-1:0] tb_l1_word,
    input  wire [`PK_FRAME_W-1:0] tb_frame,
    input  wire                   tb_slip,
    input  wire                   tb_realign,
    input  wire                   tb_realign_lane,
    input  wire [  `PK_TAG_W-1:0] tb_align_tag,
    input  wire                   tb_realign_soon,
    input  wire                   tb_realign_lane_soon,
    input  wire [  `PK_TAG_W-1:0] tb_align_tag_soon,
    input  wire                   tb_slip_soon,
    input  wire                   tb_fly_two,
    input  wire [  `PK_TAG_W-1:0] tb_fly_last_tag,
    input  wire [ `PK_WORD_W-1:0] tb_fly_last_word,
    input  wire [            7:0] slot_state,
    input  wire [           11:0] slot_tag,
    input  wire [           39:0] slot_bursts,
    output wire                   ring_rd_en,
    output wire [            1:0] ring_rd_slot,
    output wire [            8:0] ring_rd_index,
    input  wire [`PK_BURST_W-1:0] ring_rd_data,
    output wire                   brx_reset,
    output wire                   brx_reset_lane,
    output wire [ `PK_PROF_W-1:0] brx_profile,
    output wire                   brx_lock_open,
    output wire                   brx_lock_open_lane,
    output wire                   brx_lock_close,
    output wire                   brx_lock_close_lane,
    output wire                   ev_late,
    output wire                   exp_valid,
    output wire [`PK_BURST_W-1:0] exp_data,
    output wire [  `PK_TAG_W-1:0] exp_tag,
    output wire [            1:0] exp_slot
);

  localparam integer KINDS = 3;
  localparam integer QUEUE_DEPTH = 16;
  localparam integer ENTRY_W = 62;
  localparam integer OFFSET_W = 18;
  localparam [`PK_WORD_W-1:0] WORD_LAST = `PK_FRAME_WORDS - 1;
  localparam [`PK_WORD_W-1:0] WORD_PENULT = `PK_FRAME_WORDS - 2;
  localparam [OFFSET_W-1:0] FRAME_WORDS = `PK_FRAME_WORDS;

  // Strobe kinds, also the field order of the burst descriptor
  localparam [1:0] KIND_RESET = 2'd0;
  localparam [1:0] KIND_OPEN = 2'd1;
  localparam [1:0] KIND_CLOSE = 2'd2;

  // SLIP
  // The strobe of a slip cycle and the cycle after it fire nothing. The
  // queues, the readers and the reads in flight are cleared one cycle after
  // the slip, and the readers restart at the first frame planned after it.
  reg slip_reg;

  always @(posedge clk) begin
    if (rst) slip_reg <= 1'b0;
    else slip_reg <= tb_slip;
  end

  wire                  flush = slip_reg;
  wire                  hold = tb_slip | slip_reg;
  wire [ `PK_TAG_W-1:0] now_tag = tb_frame[`PK_TAG_W-1:0];
  wire [ `PK_TAG_W-1:0] restart_tag = now_tag + 3'd2;

  // QUEUES
  wire [     KINDS-1:0] rd_req;
  wire [     KINDS-1:0] rd_gnt;
  wire [           1:0] rd_slot                           [0:KINDS-1];
  wire [           8:0] rd_index                          [0:KINDS-1];
  wire [ `PK_TAG_W-1:0] rd_tag                            [0:KINDS-1];
  wire [     KINDS-1:0] push_valid;
  wire [     KINDS-1:0] push_skip;
  wire [   ENTRY_W-1:0] push_entry;
  wire [     KINDS-1:0] late_req;
  wire [     KINDS-1:0] late_gnt;
  wire [     KINDS-1:0] fire;
  wire [     KINDS-1:0] fire_lane;
  wire [`PK_PROF_W-1:0] fire_profile                      [0:KINDS-1];

  genvar k;
  generate
    for (k = 0; k < KINDS; k = k + 1) begin : g_kind
      pk_brx_queue #(
          .DEPTH(QUEUE_DEPTH)
      ) u_queue (
          .clk              (clk),
          .rst              (rst),
          .flush            (flush),
          .hold             (hold),
          .restart_tag      (restart_tag),
          .now_tag          (now_tag),
          .slot_state       (slot_state),
          .slot_tag         (slot_tag),
          .slot_bursts      (slot_bursts),
          .rd_req           (rd_req[k]),
          .rd_slot          (rd_slot[k]),
          .rd_index         (rd_index[k]),
          .rd_tag           (rd_tag[k]),
          .rd_gnt           (rd_gnt[k]),
          .push_valid       (push_valid[k]),
          .push_skip        (push_skip[k]),
          .push_entry       (push_entry),
          .fly_tag          (tb_fly_last_tag),
          .fly_word         (tb_fly_last_word),
          .fly_two          (tb_fly_two),
          .realign          (tb_realign),
          .realign_lane     (tb_realign_lane),
          .align_tag        (tb_align_tag),
          .realign_soon     (tb_realign_soon),
          .realign_lane_soon(tb_realign_lane_soon),
          .align_tag_soon   (tb_align_tag_soon),
          .slip_soon        (tb_slip_soon),
          .late_req         (late_req[k]),
          .late_gnt         (late_gnt[k]),
          .fire             (fire[k]),
          .fire_lane        (fire_lane[k]),
          .fire_profile     (fire_profile[k])
      );
    end
  endgenerate

  // RING ARBITER
  // Round robin over the three readers, one read per cycle.
  reg [1:0] last_gnt_reg;

  wire pick_reset = rd_req[0] & ((last_gnt_reg == KIND_CLOSE) | (~rd_req[1] & ~rd_req[2]) |
      ((last_gnt_reg == KIND_OPEN) & ~rd_req[2]));
  wire pick_open = rd_req[1] & ~pick_reset & ((last_gnt_reg == KIND_RESET) |
      (last_gnt_reg == KIND_CLOSE) | ~rd_req[2]);
  wire pick_close = rd_req[2] & ~pick_reset & ~pick_open;

  assign rd_gnt = {pick_close, pick_open, pick_reset};

  wire [1:0] gnt_kind = pick_close ? KIND_CLOSE : (pick_open ? KIND_OPEN : KIND_RESET);
  wire gnt_any = |rd_req;

  always @(posedge clk) begin
    if (rst) last_gnt_reg <= KIND_CLOSE;
    else if (gnt_any) last_gnt_reg <= gnt_kind;
  end

  // READ PIPELINE
  reg                 issue_valid_reg;
  reg [          1:0] issue_kind_reg;
  reg [`PK_TAG_W-1:0] issue_tag_reg;
  reg [          1:0] issue_slot_reg;
  reg [          8:0] issue_index_reg;
  reg                 wait_valid_reg;
  reg [          1:0] wait_kind_reg;
  reg [`PK_TAG_W-1:0] wait_tag_reg;
  reg                 data_valid_reg;
  reg [          1:0] data_kind_reg;
  reg [`PK_TAG_W-1:0] data_tag_reg;

  always @(posedge clk) begin
    if (rst || flush) begin
      issue_valid_reg <= 1'b0;
      wait_valid_reg  <= 1'b0;
      data_valid_reg  <= 1'b0;
    end else begin
      issue_valid_reg <= gnt_any;
      wait_valid_reg  <= issue_valid_reg;
      data_valid_reg  <= wait_valid_reg;
    end
  end

  always @(posedge clk) begin
    issue_kind_reg  <= gnt_kind;
    issue_tag_reg   <= rd_tag[gnt_kind];
    issue_slot_reg  <= rd_slot[gnt_kind];
    issue_index_reg <= rd_index[gnt_kind];
    wait_kind_reg   <= issue_kind_reg;
    wait_tag_reg    <= issue_tag_reg;
    data_kind_reg   <= wait_kind_reg;
    data_tag_reg    <= wait_tag_reg;
  end

  assign ring_rd_en = issue_valid_reg;
  assign ring_rd_slot = issue_slot_reg;
  assign ring_rd_index = issue_index_reg;

  // OFFSET TO FRAME AND WORD
  // Offsets count from word 0 of the planned frame. A negative one borrows
  // a frame, one of a frame length or more carries a frame.
  reg [OFFSET_W-1:0] offset;

  always @(*) begin
    case (data_kind_reg)
      KIND_OPEN: offset = ring_rd_data[35:18];
      KIND_CLOSE: offset = ring_rd_data[53:36];
      default: offset = ring_rd_data[17:0];
    endcase
  end

  wire                  offset_neg = offset[OFFSET_W-1];
  wire                  offset_over = ~offset_neg & (offset >= FRAME_WORDS);
  wire [  OFFSET_W-1:0] offset_plus = offset + FRAME_WORDS;
  wire [  OFFSET_W-1:0] offset_minus = offset - FRAME_WORDS;

  reg                   conv_valid_reg;
  reg  [           1:0] conv_kind_reg;
  reg  [ `PK_TAG_W-1:0] conv_tag_reg;
  reg  [`PK_WORD_W-1:0] conv_word_reg;
  reg  [`PK_PROF_W-1:0] conv_profile_reg;

  always @(posedge clk) begin
    if (rst || flush) conv_valid_reg <= 1'b0;
    else conv_valid_reg <= data_valid_reg;
  end

  // A window part without a strobe of this kind carries the none marker. Its
  // read still retires in the queue, but nothing is pushed.
  reg conv_none_reg;
  reg push_none_reg;

  always @(posedge clk) begin
    conv_none_reg <= (offset == `PK_BD_NONE);
    push_none_reg <= conv_none_reg;
  end

  always @(posedge clk) begin
    conv_kind_reg    <= data_kind_reg;
    conv_profile_reg <= ring_rd_data[55:54];
    if (offset_neg) begin
      conv_tag_reg  <= data_tag_reg - 3'd1;
      conv_word_reg <= offset_plus[`PK_WORD_W-1:0];
    end else if (offset_over) begin
      conv_tag_reg  <= data_tag_reg + 3'd1;
      conv_word_reg <= offset_minus[`PK_WORD_W-1:0];
    end else begin
      conv_tag_reg  <= data_tag_reg;
      conv_word_reg <= offset[`PK_WORD_W-1:0];
    end
  end

  // ONE AND TWO WORDS EARLIER
  wire [ `PK_TAG_W-1:0] conv_tag_prev = conv_tag_reg - 3'd1;
  wire [`PK_WORD_W-1:0] conv_word_m1 = conv_word_reg - 17'd1;
  wire [`PK_WORD_W-1:0] conv_word_m2 = conv_word_reg - 17'd2;
  wire                  conv_word_zero = (conv_word_reg == 17'd0);
  wire                  conv_word_one = (conv_word_reg == 17'd1);

  reg                   push_valid_reg;
  reg  [           1:0] push_kind_reg;
  reg  [   ENTRY_W-1:0] push_entry_reg;

  always @(posedge clk) begin
    if (rst || flush) push_valid_reg <= 1'b0;
    else push_valid_reg <= conv_valid_reg;
  end

  always @(posedge clk) begin
    push_kind_reg <= conv_kind_reg;
    push_entry_reg[16:0] <= conv_word_reg;
    push_entry_reg[19:17] <= conv_tag_reg;
    push_entry_reg[39:20] <= conv_word_zero ? {conv_tag_prev, WORD_LAST} :
        {conv_tag_reg, conv_word_m1};
    if (conv_word_zero) push_entry_reg[59:40] <= {conv_tag_prev, WORD_PENULT};
    else if (conv_word_one) push_entry_reg[59:40] <= {conv_tag_prev, WORD_LAST};
    else push_entry_reg[59:40] <= {conv_tag_reg, conv_word_m2};
    push_entry_reg[61:60] <= (conv_kind_reg == KIND_RESET) ? conv_profile_reg : {`PK_PROF_W{1'b0}};
  end

  wire [KINDS-1:0] push_kind = {
    push_kind_reg == KIND_CLOSE, push_kind_reg == KIND_OPEN, push_kind_reg == KIND_RESET
  };

  assign push_skip  = {KINDS{push_valid_reg & push_none_reg}} & push_kind;
  assign push_valid = {KINDS{push_valid_reg & ~push_none_reg}} & push_kind;
  assign push_entry = push_entry_reg;

  // LATE COUNT
  // The queues drop late entries at once and keep a count of them. One queue
  // gives up one of its count per cycle, so every drop is counted once.
  reg ev_late_reg;

  assign late_gnt = {
    late_req[2] & ~late_req[1] & ~late_req[0], late_req[1] & ~late_req[0], late_req[0]
  };

  always @(posedge clk) begin
    if (rst) ev_late_reg <= 1'b0;
    else ev_late_reg <= |late_req;
  end

  // EXPECTED BURSTS
  // Every burst passes the lock-open reader once, so its reads feed the monitor.
  reg                   exp_valid_reg;
  reg [`PK_BURST_W-1:0] exp_data_reg;
  reg [  `PK_TAG_W-1:0] exp_tag_reg;

  always @(posedge clk) begin
    if (rst || flush) exp_valid_reg <= 1'b0;
    else exp_valid_reg <= data_valid_reg && (data_kind_reg == KIND_OPEN);
  end

  always @(posedge clk) begin
    exp_data_reg <= ring_rd_data;
    exp_tag_reg  <= data_tag_reg;
  end

  assign exp_valid = exp_valid_reg;
  assign exp_data = exp_data_reg;
  assign exp_tag = exp_tag_reg;
  assign exp_slot = exp_tag_reg[1:0];

  // OUTPUTS
  assign brx_reset = fire[KIND_RESET];
  assign brx_reset_lane = fire_lane[KIND_RESET];
  assign brx_profile = fire_profile[KIND_RESET];
  assign brx_lock_open = fire[KIND_OPEN];
  assign brx_lock_open_lane = fire_lane[KIND_OPEN];
  assign brx_lock_close = fire[KIND_CLOSE];
  assign brx_lock_close_lane = fire_lane[KIND_CLOSE];
  assign ev_late = ev_late_reg;

  // The published time is left to the bound checker.
  wire unused_time = ^{tb_l0_tag, tb_l0_word, tb_l1_valid, tb_l1_tag, tb_l1_word};

  wire unused_ok = ^{tb_frame[`PK_FRAME_W-1:`PK_TAG_W], fire_profile[1],
                     fire_profile[2], offset_plus[OFFSET_W-1:`PK_WORD_W],
                     offset_minus[OFFSET_W-1:`PK_WORD_W]};

endmodule
