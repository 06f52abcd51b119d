// Arrival monitor: delimiter matching, drift, missing bursts and rogue energy.
`include "pk_defs.vh"

module pk_mon #(
    parameter ROGUE_EN = 1,
    parameter DEPTH    = 64
) (
    input  wire                   clk,
    input  wire                   rst,
    output wire                   mon_init_done,
    input  wire [  `PK_TAG_W-1:0] tb_l0_tag,
    input  wire [ `PK_WORD_W-1:0] tb_l0_word,
    input  wire                   tb_l1_valid,
    input  wire [  `PK_TAG_W-1:0] tb_l1_tag,
    input  wire [ `PK_WORD_W-1:0] tb_l1_word,
    input  wire                   tb_slip,
    input  wire                   phy_meas_valid,
    input  wire [ `PK_WORD_W-1:0] phy_meas_word,
    input  wire [            4:0] phy_meas_bit,
    input  wire [            1:0] phy_energy,
    input  wire                   exp_valid,
    input  wire [`PK_BURST_W-1:0] exp_data,
    input  wire [  `PK_TAG_W-1:0] exp_tag,
    input  wire [            1:0] exp_slot,
    input  wire [           15:0] cfg_drift_window,
    input  wire [           15:0] cfg_drift_thresh,
    input  wire [            3:0] cfg_drift_shift,
    input  wire [            7:0] cfg_miss_limit,
    output wire                   ctx_op_valid,
    input  wire                   ctx_op_ready,
    output wire [  `PK_ONU_W-1:0] ctx_op_addr,
    output wire [   `PK_OP_W-1:0] ctx_op_code,
    output wire [           63:0] ctx_op_arg,
    input  wire                   ctx_op_rvalid,
    input  wire [           63:0] ctx_op_rdata,
    output wire                   mon_eqd_valid,
    input  wire                   mon_eqd_ready,
    output wire [  `PK_ONU_W-1:0] mon_eqd_onu,
    output wire [  `PK_EQD_W-1:0] mon_eqd_value,
    input  wire                   eqd_done_valid,
    input  wire [  `PK_ONU_W-1:0] eqd_done_onu,
    output wire                   mon_suspend_valid,
    output wire [  `PK_ONU_W-1:0] mon_suspend_onu,
    output wire [            1:0] mon_suspend_cause,
    output wire                   rx_valid,
    output wire [  `PK_ONU_W-1:0] rx_onu,
    output wire [  `PK_TAG_W-1:0] rx_tag,
    output wire [            1:0] rx_slot,
    output wire [            9:0] rx_first,
    output wire [            4:0] rx_count,
    output wire                   ev_mon_unmatched,
    output wire                   ev_mon_missing,
    output wire                   ev_mon_suspend,
    output wire [            1:0] ev_rogue,
    output wire [           31:0] rogue_frame_count
);

  localparam integer TIME_W = `PK_TAG_W + `PK_WORD_W;
  localparam integer OFS_W = `PK_BD_OFS_W + 1;
  localparam signed [OFS_W-1:0] FRAME_WORDS = `PK_FRAME_WORDS;
  localparam [11:0] DECIDE_LAG = 12'd384;  // words in the 256 cycles a delimiter may lag
  localparam signed [19:0] FRAME_WORDS_20 = `PK_FRAME_WORDS;
  localparam integer OP_W = `PK_ONU_W + 16 + 3 + 3;  // ONU, error, shift, flags
  localparam integer SUSP_W = `PK_ONU_W + 2;
  localparam integer CORR_W = `PK_ONU_W + `PK_EQD_W;
  localparam [22:0] EQD_TOP = (1 << `PK_EQD_W) - 1;
  localparam integer OP_DEPTH = 64;  // sized by the queue bound of the specification
  localparam integer RESET_DEPTH = 32;
  localparam integer SUSP_DEPTH = 64;

  // Offset from word 0 of frame tag to a time, borrowing or carrying a frame.
  function [TIME_W-1:0] to_time;
    input [`PK_TAG_W-1:0] tag;
    input signed [OFS_W-1:0] offset;
    reg [`PK_WORD_W-1:0] plus;
    reg [`PK_WORD_W-1:0] minus;
    begin
      plus  = offset[`PK_WORD_W-1:0] + FRAME_WORDS[`PK_WORD_W-1:0];
      minus = offset[`PK_WORD_W-1:0] - FRAME_WORDS[`PK_WORD_W-1:0];
      if (offset < 0) to_time = {tag - 3'd1, plus};
      else if (offset >= FRAME_WORDS) to_time = {tag + 3'd1, minus};
      else to_time = {tag, offset[`PK_WORD_W-1:0]};
    end
  endfunction

  // SLIP AND INIT
  reg slip_reg;
  reg init_done_reg;

  always @(posedge clk) begin
    if (rst) begin
      slip_reg      <= 1'b0;
      init_done_reg <= 1'b0;
    end else begin
      slip_reg      <= tb_slip;
      init_done_reg <= 1'b1;
    end
  end

  wire flush = slip_reg;

  assign mon_init_done = init_done_reg;

  // LOAD, STAGE 1
  // The extent end is formed on offsets, ahead of the frame conversion.
  wire signed [      OFS_W-1:0] exp_reset = {exp_data[`PK_BD_OFS_W-1], exp_data[`PK_BD_RESET]};
  wire signed [      OFS_W-1:0] exp_open = {exp_data[`PK_BD_OFS_W-1+18], exp_data[`PK_BD_OPEN]};
  wire signed [      OFS_W-1:0] exp_close = {exp_data[`PK_BD_OFS_W-1+36], exp_data[`PK_BD_CLOSE]};
  wire signed [      OFS_W-1:0] exp_last = {exp_data[`PK_BD_OFS_W-1+99], exp_data[`PK_BD_LAST]};

  // A window of two parts gives its first part no close and its second part no
  // reset or open. The first part is closed at its last word (the frame end)
  // and the second opened at word 0, so the parts hold the window between them.
  wire                          close_none = exp_data[`PK_BD_CLOSE] == `PK_BD_NONE;
  wire                          open_none = exp_data[`PK_BD_OPEN] == `PK_BD_NONE;
  wire                          reset_none = exp_data[`PK_BD_RESET] == `PK_BD_NONE;

  reg                           load1_valid_reg;
  reg         [`PK_BURST_W-1:0] load1_data_reg;
  reg         [  `PK_TAG_W-1:0] load1_tag_reg;
  reg         [            1:0] load1_slot_reg;
  reg signed  [      OFS_W-1:0] load1_reset_reg;
  reg signed  [      OFS_W-1:0] load1_open_reg;
  reg signed  [      OFS_W-1:0] load1_close_reg;
  reg signed  [      OFS_W-1:0] load1_extent_reg;

  always @(posedge clk) begin
    if (rst || flush) load1_valid_reg <= 1'b0;
    else load1_valid_reg <= exp_valid;
  end

  always @(posedge clk) begin
    load1_data_reg <= exp_data;
    load1_tag_reg <= exp_tag;
    load1_slot_reg <= exp_slot;
    load1_reset_reg <= reset_none ? {OFS_W{1'b0}} : exp_reset;
    load1_open_reg <= open_none ? {OFS_W{1'b0}} : exp_open;
    load1_close_reg <= close_none ? exp_last : exp_close;
    load1_extent_reg <= (close_none || exp_last > exp_close) ? exp_last : exp_close;
  end

  // LOAD, STAGE 2
  reg                 load2_valid_reg;
  reg [   TIME_W-1:0] load2_reset_reg;
  reg [   TIME_W-1:0] load2_open_reg;
  reg [   TIME_W-1:0] load2_close_reg;
  reg [   TIME_W-1:0] load2_extent_reg;
  reg [   TIME_W-1:0] load2_delim_reg;
  reg [`PK_ONU_W-1:0] load2_onu_reg;
  reg [`PK_TAG_W-1:0] load2_tag_reg;
  reg [          1:0] load2_slot_reg;
  reg [          9:0] load2_first_reg;
  reg [          4:0] load2_count_reg;
  reg [          1:0] load2_kind_reg;

  always @(posedge clk) begin
    if (rst || flush) load2_valid_reg <= 1'b0;
    else load2_valid_reg <= load1_valid_reg;
  end

  always @(posedge clk) begin
    load2_reset_reg <= to_time(load1_tag_reg, load1_reset_reg);
    load2_open_reg <= to_time(load1_tag_reg, load1_open_reg);
    load2_close_reg <= to_time(load1_tag_reg, load1_close_reg);
    load2_delim_reg <= to_time(load1_tag_reg, {load1_data_reg[81], load1_data_reg[`PK_BD_DELIM]});
    load2_extent_reg <= to_time(load1_tag_reg, load1_extent_reg);
    load2_onu_reg <= load1_data_reg[`PK_BD_ONU];
    load2_tag_reg <= load1_tag_reg;
    load2_slot_reg <= load1_slot_reg;
    load2_first_reg <= load1_data_reg[`PK_BD_FIRST];
    load2_count_reg <= load1_data_reg[`PK_BD_COUNT];
    load2_kind_reg <= load1_data_reg[`PK_BD_KIND];
  end

  // INPUTS, STAGE 0
  reg                  in_meas_reg;
  reg [`PK_WORD_W-1:0] in_word_reg;
  reg [           4:0] in_bit_reg;
  reg [           1:0] in_energy_reg;
  reg [    TIME_W-1:0] in_lane0_reg;
  reg                  in_two_reg;
  reg [    TIME_W-1:0] in_lane1_reg;

  always @(posedge clk) begin
    if (rst) begin
      in_meas_reg   <= 1'b0;
      in_energy_reg <= 2'b00;
    end else begin
      in_meas_reg   <= phy_meas_valid;
      in_energy_reg <= phy_energy & {tb_l1_valid, 1'b1};
    end
  end

  always @(posedge clk) begin
    in_word_reg  <= phy_meas_word;
    in_bit_reg   <= phy_meas_bit;
    in_lane0_reg <= {tb_l0_tag, tb_l0_word};
    in_two_reg   <= tb_l1_valid;
    in_lane1_reg <= {tb_l1_tag, tb_l1_word};
  end

  // MEASUREMENT FRAME, STAGE 1
  // A word later than the last word of the cycle was measured in the frame
  // before.
  wire [    TIME_W-1:0] in_last = in_two_reg ? in_lane1_reg : in_lane0_reg;
  wire                  in_before = in_word_reg > in_last[`PK_WORD_W-1:0];
  wire [ `PK_TAG_W-1:0] in_tag = in_last[TIME_W-1:`PK_WORD_W] - {2'b00, in_before};

  reg                   probe_meas_reg;
  reg  [    TIME_W-1:0] probe_time_reg;
  reg  [           4:0] probe_bit_reg;
  reg  [           1:0] probe_energy_reg;
  reg  [    TIME_W-1:0] probe_lane0_reg;
  reg  [`PK_WORD_W-1:0] probe_lane1_word_reg;
  reg  [    TIME_W-1:0] probe_ahead0_reg;
  reg  [    TIME_W-1:0] probe_ahead1_reg;
  reg  [    TIME_W-1:0] probe_back0_reg;
  reg                   probe_two_reg;

  // DRIFT MARGIN
  // An honest ONU may be up to DRIFT_WINDOW bits early or late, so energy is
  // compared with the extent start from the lane time plus that many whole
  // words, and with the extent end from the lane time less them.
  reg  [          11:0] margin_reg;
  wire [          16:0] margin_sum = {1'b0, cfg_drift_window} + 17'd31;

  always @(posedge clk) begin
    margin_reg <= margin_sum[16:5];
  end

  function [TIME_W-1:0] back_time;
    input [TIME_W-1:0] lane_time;
    input [11:0] margin;
    reg [`PK_WORD_W-1:0] word;
    reg [`PK_WORD_W-1:0] less;
    begin
      word = lane_time[`PK_WORD_W-1:0];
      less = word - {5'd0, margin};
      if (word < {5'd0, margin})
        back_time = {lane_time[TIME_W-1:`PK_WORD_W] - 3'd1, less + FRAME_WORDS[`PK_WORD_W-1:0]};
      else back_time = {lane_time[TIME_W-1:`PK_WORD_W], less};
    end
  endfunction

  function [TIME_W-1:0] ahead_time;
    input [TIME_W-1:0] lane_time;
    input [11:0] margin;
    reg [`PK_WORD_W-1:0] more;
    begin
      more = lane_time[`PK_WORD_W-1:0] + {5'd0, margin};
      if (more >= FRAME_WORDS[`PK_WORD_W-1:0])
        ahead_time = {lane_time[TIME_W-1:`PK_WORD_W] + 3'd1, more - FRAME_WORDS[`PK_WORD_W-1:0]};
      else ahead_time = {lane_time[TIME_W-1:`PK_WORD_W], more};
    end
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      probe_meas_reg   <= 1'b0;
      probe_energy_reg <= 2'b00;
    end else begin
      probe_meas_reg   <= in_meas_reg;
      probe_energy_reg <= in_energy_reg;
    end
  end

  always @(posedge clk) begin
    probe_time_reg <= {in_tag, in_word_reg};
    probe_bit_reg <= in_bit_reg;
    probe_lane0_reg <= in_lane0_reg;
    probe_lane1_word_reg <= in_lane1_reg[`PK_WORD_W-1:0];
    probe_ahead0_reg <= ahead_time(in_lane0_reg, margin_reg);
    probe_ahead1_reg <= ahead_time(in_lane1_reg, margin_reg);
    probe_back0_reg <= back_time(in_lane0_reg, margin_reg);
    probe_two_reg <= in_two_reg;
  end

  // CHECK, STAGE 2
  // The list registers its compares, so these carry the probe one cycle on
  // and give the time every decision is taken against.
  reg [    TIME_W-1:0] check_time_reg;
  reg [           4:0] check_bit_reg;
  reg [           1:0] check_energy_reg;
  reg [    TIME_W-1:0] check_lane0_reg;
  reg [    TIME_W-1:0] check_decide_reg;  // lane-0 time less DECIDE_LAG
  reg [`PK_WORD_W-1:0] check_lane1_word_reg;
  reg                  check_two_reg;

  always @(posedge clk) begin
    if (rst) begin
      check_energy_reg <= 2'b00;
    end else begin
      check_energy_reg <= probe_energy_reg;
    end
  end

  always @(posedge clk) begin
    check_time_reg <= probe_time_reg;
    check_bit_reg <= probe_bit_reg;
    check_lane0_reg <= probe_lane0_reg;
    check_decide_reg <= back_time(probe_lane0_reg, DECIDE_LAG);
    check_lane1_word_reg <= probe_lane1_word_reg;
    check_two_reg <= probe_two_reg;
  end

  // EXPECTED BURSTS
  wire                 load_full;
  wire                 match_valid;
  wire                 match_window;
  wire [   TIME_W-1:0] match_delim;
  wire [`PK_ONU_W-1:0] match_onu;
  wire [`PK_TAG_W-1:0] match_tag;
  wire [          1:0] match_slot;
  wire [          9:0] match_first;
  wire [          4:0] match_count;
  wire                 unmatched;
  wire                 miss_valid;
  wire [`PK_ONU_W-1:0] miss_onu;
  wire                 inside_lane0;
  wire                 inside_lane1;

  pk_mon_list #(
      .DEPTH (DEPTH),
      .ENERGY(ROGUE_EN)
  ) u_list (
      .clk              (clk),
      .rst              (rst),
      .flush            (flush),
      .load_valid       (load2_valid_reg),
      .load_reset       (load2_reset_reg),
      .load_open        (load2_open_reg),
      .load_close       (load2_close_reg),
      .load_extent      (load2_extent_reg),
      .load_delim       (load2_delim_reg),
      .load_onu         (load2_onu_reg),
      .load_tag         (load2_tag_reg),
      .load_slot        (load2_slot_reg),
      .load_first       (load2_first_reg),
      .load_count       (load2_count_reg),
      .load_kind        (load2_kind_reg),
      .load_full        (load_full),
      .probe_meas       (probe_meas_reg),
      .probe_meas_time  (probe_time_reg),
      .probe_lane0_ahead(probe_ahead0_reg),
      .probe_lane1_ahead(probe_ahead1_reg),
      .probe_lane0_back (probe_back0_reg),
      .now_time         (check_lane0_reg),
      .decide_time      (check_decide_reg),
      .match_valid      (match_valid),
      .match_window     (match_window),
      .match_delim      (match_delim),
      .match_onu        (match_onu),
      .match_tag        (match_tag),
      .match_slot       (match_slot),
      .match_first      (match_first),
      .match_count      (match_count),
      .unmatched        (unmatched),
      .miss_valid       (miss_valid),
      .miss_onu         (miss_onu),
      .inside_lane0     (inside_lane0),
      .inside_lane1     (inside_lane1)
  );

  // MATCHED BURST, STAGE 3
  reg                 hit_valid_reg;
  reg [   TIME_W-1:0] hit_meas_reg;
  reg [          4:0] hit_bit_reg;
  reg                 hit_miss_reg;
  reg [`PK_ONU_W-1:0] hit_miss_onu_reg;
  reg                 unmatched_reg;

  always @(posedge clk) begin
    if (rst) begin
      hit_valid_reg <= 1'b0;
      hit_miss_reg  <= 1'b0;
      unmatched_reg <= 1'b0;
    end else begin
      hit_valid_reg <= match_valid & ~match_window;
      hit_miss_reg  <= miss_valid;
      unmatched_reg <= unmatched;
    end
  end

  always @(posedge clk) begin
    hit_meas_reg     <= check_time_reg;
    hit_bit_reg      <= check_bit_reg;
    hit_miss_onu_reg <= miss_onu;
  end

  assign rx_valid         = hit_valid_reg;
  assign rx_onu           = match_onu;
  assign rx_tag           = match_tag;
  assign rx_slot          = match_slot;
  assign rx_first         = match_first;
  assign rx_count         = match_count;
  assign ev_mon_unmatched = unmatched_reg;
  assign ev_mon_missing   = hit_miss_reg;

  // ARRIVAL ERROR, STAGE 4
  // Words apart across at most one frame boundary, formed in parallel for
  // the three cases. The bit offset fills the low bits of the error.
  wire [`PK_TAG_W-1:0] hit_frames = hit_meas_reg[TIME_W-1:`PK_WORD_W] -
      match_delim[TIME_W-1:`PK_WORD_W];
  wire signed [19:0] hit_meas_word = $signed({3'b000, hit_meas_reg[`PK_WORD_W-1:0]});
  wire signed [19:0] hit_delim_word = $signed({3'b000, match_delim[`PK_WORD_W-1:0]});
  wire signed [19:0] hit_same = hit_meas_word - hit_delim_word;
  wire signed [19:0] hit_later = hit_meas_word - hit_delim_word + FRAME_WORDS_20;
  wire signed [19:0] hit_earlier = hit_meas_word - hit_delim_word - FRAME_WORDS_20;
  wire signed [19:0] hit_apart = (hit_frames == 3'd1) ? hit_later :
      ((hit_frames == 3'd7) ? hit_earlier : hit_same);

  reg err_valid_reg;
  reg signed [24:0] err_reg;
  reg [`PK_ONU_W-1:0] err_onu_reg;
  reg err_miss_reg;
  reg [`PK_ONU_W-1:0] err_miss_onu_reg;

  always @(posedge clk) begin
    if (rst) begin
      err_valid_reg <= 1'b0;
      err_miss_reg  <= 1'b0;
    end else begin
      err_valid_reg <= hit_valid_reg;
      err_miss_reg  <= hit_miss_reg;
    end
  end

  always @(posedge clk) begin
    err_reg          <= {hit_apart, hit_bit_reg};
    err_onu_reg      <= match_onu;
    err_miss_onu_reg <= hit_miss_onu_reg;
  end

  // OPS, STAGE 5
  // A missing burst goes ahead of a burst received in the same cycle, which
  // is the later of the two.
  wire signed [24:0] window = $signed({9'd0, cfg_drift_window});
  wire beyond = (err_reg > window) | (err_reg < -window);
  wire [2:0] shift = cfg_drift_shift[3] ? 3'd7 : cfg_drift_shift[2:0];

  // Op entry: ONU, error, shift, then sample, clear run and add to run.
  wire [OP_W-1:0] op_miss = {err_miss_onu_reg, 16'd0, 3'd0, 3'b001};
  wire [OP_W-1:0] op_hit = {err_onu_reg, err_reg[15:0], shift, ~beyond, 2'b10};

  wire op_room;
  wire op_out_valid;
  wire [OP_W-1:0] op_out;
  wire op_out_ready;
  wire [$clog2(OP_DEPTH+1)-1:0] op_level;

  pk_mon_queue #(
      .DEPTH(OP_DEPTH),
      .WIDTH(OP_W)
  ) u_ops (
      .clk        (clk),
      .rst        (rst),
      .push_first (err_miss_reg),
      .data_first (op_miss),
      .push_second(err_valid_reg),
      .data_second(op_hit),
      .room       (op_room),
      .out_valid  (op_out_valid),
      .out_data   (op_out),
      .out_ready  (op_out_ready),
      .count      (op_level)
  );

  // RESETS OF THE ACCUMULATOR
  wire                             block_reset;
  wire [            `PK_ONU_W-1:0] block_onu;
  wire                             reset_room;
  wire                             reset_out_valid;
  wire [            `PK_ONU_W-1:0] reset_out;
  wire                             reset_out_ready;
  wire [$clog2(RESET_DEPTH+1)-1:0] reset_level;

  pk_mon_queue #(
      .DEPTH(RESET_DEPTH),
      .WIDTH(`PK_ONU_W)
  ) u_resets (
      .clk        (clk),
      .rst        (rst),
      .push_first (block_reset),
      .data_first (block_onu),
      .push_second(eqd_done_valid),
      .data_second(eqd_done_onu),
      .room       (reset_room),
      .out_valid  (reset_out_valid),
      .out_data   (reset_out),
      .out_ready  (reset_out_ready),
      .count      (reset_level)
  );

  // CONTEXT PORT
  // Resets go first. The ONU and kind of every op in flight wait for its
  // answer, which comes back in order.
  wire                   track_ready;
  wire                   track_valid;
  wire [    `PK_ONU_W:0] track_out;
  wire [$clog2(8+1)-1:0] track_level;

  wire                   use_reset = reset_out_valid;
  wire [  `PK_ONU_W-1:0] issue_onu = use_reset ? reset_out : op_out[OP_W-1-:`PK_ONU_W];
  wire [            2:0] issue_flags = use_reset ? 3'b000 : op_out[2:0];
  wire                   issue_miss = ~use_reset & op_out[0];
  wire                   issue = ctx_op_valid & ctx_op_ready;

  reg  [           63:0] issue_arg;

  always @(*) begin
    issue_arg = 64'd0;
    issue_arg[`PK_MON_ERR] = op_out[21:6];
    issue_arg[`PK_MON_SHIFT] = op_out[5:3];
    issue_arg[`PK_MON_SAMPLE] = issue_flags[2];
    issue_arg[`PK_MON_MISS_CLR] = issue_flags[1];
    issue_arg[`PK_MON_MISS_INC] = issue_flags[0];
    issue_arg[`PK_MON_RESET] = use_reset;
    if (use_reset) begin
      issue_arg[`PK_MON_ERR]   = 16'd0;
      issue_arg[`PK_MON_SHIFT] = 3'd0;
    end
  end

  assign ctx_op_valid    = (reset_out_valid | op_out_valid) & track_ready;
  assign ctx_op_addr     = issue_onu;
  assign ctx_op_code     = `PK_OP_MON;
  assign ctx_op_arg      = issue_arg;
  assign reset_out_ready = ctx_op_ready & track_ready;
  assign op_out_ready    = ctx_op_ready & track_ready & ~use_reset;

  pk_fifo #(
      .DEPTH(8),
      .WIDTH(`PK_ONU_W + 1)
  ) u_track (
      .clk      (clk),
      .rst      (rst),
      .in_valid (issue),
      .in_data  ({issue_miss, issue_onu}),
      .in_ready (track_ready),
      .out_valid(track_valid),
      .out_data (track_out),
      .out_ready(ctx_op_rvalid),
      .count    (track_level)
  );

  // ANSWERS
  reg                 ans_valid_reg;
  reg                 ans_miss_reg;
  reg [`PK_ONU_W-1:0] ans_onu_reg;
  reg [         63:0] ans_data_reg;

  always @(posedge clk) begin
    if (rst) ans_valid_reg <= 1'b0;
    else ans_valid_reg <= ctx_op_rvalid & track_valid;
  end

  always @(posedge clk) begin
    ans_miss_reg <= track_out[`PK_ONU_W];
    ans_onu_reg  <= track_out[`PK_ONU_W-1:0];
    ans_data_reg <= ctx_op_rdata;
  end

  // CORRECTION
  // A closed block whose mean passes the threshold becomes an EqD update and
  // the entry stays held. Otherwise, or with no room for the update, the
  // accumulator is reset at once.
  wire signed [15:0] mean = ans_data_reg[`PK_OCX_DRIFT];
  wire signed [16:0] thresh = $signed({1'b0, cfg_drift_thresh});
  wire block = ans_valid_reg & ans_data_reg[`PK_OCX_BLOCK];
  wire exceed = ($signed({mean[15], mean}) > thresh) | ($signed({mean[15], mean}) < -thresh);
  wire signed [23:0] corrected = $signed(
      {2'b00, ans_data_reg[`PK_OCX_EQD]}
  ) - $signed(
      {{8{mean[15]}}, mean}
  );
  wire [`PK_EQD_W-1:0] corrected_eqd = corrected[23] ? {`PK_EQD_W{1'b0}} :
      ((corrected[22:0] > EQD_TOP) ? EQD_TOP[`PK_EQD_W-1:0] : corrected[`PK_EQD_W-1:0]);

  wire corr_ready;
  wire corr_valid = block & exceed & corr_ready;
  wire [CORR_W-1:0] corr_out;
  wire [$clog2(4+1)-1:0] corr_level;

  assign block_reset = block & ~corr_valid;
  assign block_onu   = ans_onu_reg;

  pk_fifo #(
      .DEPTH(4),
      .WIDTH(CORR_W)
  ) u_corr (
      .clk      (clk),
      .rst      (rst),
      .in_valid (corr_valid),
      .in_data  ({ans_onu_reg, corrected_eqd}),
      .in_ready (corr_ready),
      .out_valid(mon_eqd_valid),
      .out_data (corr_out),
      .out_ready(mon_eqd_ready),
      .count    (corr_level)
  );

  assign mon_eqd_onu   = corr_out[CORR_W-1-:`PK_ONU_W];
  assign mon_eqd_value = corr_out[`PK_EQD_W-1:0];

  // SUSPENSION
  wire miss_limit = ans_valid_reg & ans_miss_reg & (cfg_miss_limit != 8'd0) &
      (ans_data_reg[`PK_OCX_MISS] == cfg_miss_limit);
  wire window_suspend = err_valid_reg & beyond;

  wire susp_room;
  wire susp_valid;
  wire [SUSP_W-1:0] susp_out;
  wire [$clog2(SUSP_DEPTH+1)-1:0] susp_level;

  pk_mon_queue #(
      .DEPTH(SUSP_DEPTH),
      .WIDTH(SUSP_W)
  ) u_susp (
      .clk        (clk),
      .rst        (rst),
      .push_first (miss_limit),
      .data_first ({`PK_SUSP_MISSING, ans_onu_reg}),
      .push_second(window_suspend),
      .data_second({`PK_SUSP_WINDOW, err_onu_reg}),
      .room       (susp_room),
      .out_valid  (susp_valid),
      .out_data   (susp_out),
      .out_ready  (1'b1),
      .count      (susp_level)
  );

  reg                 susp_valid_reg;
  reg [`PK_ONU_W-1:0] susp_onu_reg;
  reg [          1:0] susp_cause_reg;

  always @(posedge clk) begin
    if (rst) begin
      susp_valid_reg <= 1'b0;
      susp_onu_reg   <= {`PK_ONU_W{1'b0}};
      susp_cause_reg <= 2'd0;
    end else begin
      susp_valid_reg <= susp_valid;
      if (susp_valid) begin
        susp_onu_reg   <= susp_out[`PK_ONU_W-1:0];
        susp_cause_reg <= susp_out[SUSP_W-1-:2];
      end
    end
  end

  assign mon_suspend_valid = susp_valid_reg;
  assign mon_suspend_onu   = susp_onu_reg;
  assign mon_suspend_cause = susp_cause_reg;
  assign ev_mon_suspend    = susp_valid_reg;

  // ROGUE ENERGY
  generate
    if (ROGUE_EN != 0) begin : g_rogue
      wire rogue_lane0 = check_energy_reg[0] & ~inside_lane0;
      wire rogue_lane1 = check_energy_reg[1] & ~inside_lane1;
      wire start_lane0 = (check_lane0_reg[`PK_WORD_W-1:0] == {`PK_WORD_W{1'b0}});
      wire start_lane1 = check_two_reg & (check_lane1_word_reg == {`PK_WORD_W{1'b0}});

      reg [1:0] rogue_reg;
      reg [16:0] frame_acc_reg;
      reg [16:0] frame_count_reg;

      // Word 0 in lane 1 leaves the lane-0 word to the frame that ends.
      always @(posedge clk) begin
        if (rst) begin
          rogue_reg       <= 2'd0;
          frame_acc_reg   <= 17'd0;
          frame_count_reg <= 17'd0;
        end else begin
          rogue_reg <= {1'b0, rogue_lane0} + {1'b0, rogue_lane1};
          if (start_lane0) begin
            frame_count_reg <= frame_acc_reg;
            frame_acc_reg   <= {16'd0, rogue_lane0} + {16'd0, rogue_lane1};
          end else if (start_lane1) begin
            frame_count_reg <= frame_acc_reg + {16'd0, rogue_lane0};
            frame_acc_reg   <= {16'd0, rogue_lane1};
          end else begin
            frame_acc_reg <= frame_acc_reg + {16'd0, rogue_lane0} + {16'd0, rogue_lane1};
          end
        end
      end

      assign ev_rogue          = rogue_reg;
      assign rogue_frame_count = {15'd0, frame_count_reg};
    end else begin : g_no_rogue
      assign ev_rogue          = 2'd0;
      assign rogue_frame_count = 32'd0;
      wire unused_ok = ^{check_energy_reg, inside_lane0, inside_lane1, check_two_reg,
                         check_lane1_word_reg};
    end
  endgenerate

  wire unused_ok = ^{load_full, margin_sum[4:0], op_room, op_level, reset_room, reset_level, track_level,
                     corr_level, susp_room, susp_level, check_time_reg[0],
                     load1_data_reg[`PK_BD_RESET], load1_data_reg[`PK_BD_OPEN],
                     load1_data_reg[`PK_BD_CLOSE], load1_data_reg[`PK_BD_PROF],
                     load1_data_reg[`PK_BD_LAST], err_reg[24:16], ans_data_reg[63:56],
                     ans_data_reg[31], ans_data_reg[29:22]};

endmodule
