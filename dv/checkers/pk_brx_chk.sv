// Invariants of the strobe unit, bound to pk_brx and pk_brx_queue.
module pk_brx_queue_chk (
    input logic       clk,
    input logic       rst,
    input logic       flush,
    input logic       rd_req,
    input logic       rd_gnt,
    input logic       push_valid,
    input logic       fifo_in_ready,
    input logic [2:0] inflight_reg,
    input logic       reading_reg,
    input logic [9:0] index_reg,
    input logic [9:0] count_reg,
    input logic       hit,
    input logic       late,
    input logic       push_skip,
    input logic [8:0] rd_index,
    input logic [2:0] rd_tag,
    input logic [61:0] push_entry,
    input logic [4:0] queued,
    input logic       head_valid,
    input logic [61:0] head,
    input logic       pop
);

  // READS
  a_gnt_needs_req :
  assert property (@(posedge clk) disable iff (rst) rd_gnt |-> rd_req);
  a_index_in_frame :
  assert property (@(posedge clk) disable iff (rst) reading_reg |-> index_reg < count_reg);
  a_inflight_bound :
  assert property (@(posedge clk) disable iff (rst) inflight_reg <= 3'd5);
  a_push_has_read :
  assert property (@(posedge clk) disable iff (rst) push_valid |-> inflight_reg != 3'd0);

  // QUEUE
  a_no_overflow :
  assert property (@(posedge clk) disable iff (rst) push_valid |-> fifo_in_ready);
  a_hit_not_late :
  assert property (@(posedge clk) disable iff (rst) !(hit && late));


  // COVERAGE
  c_brx_late :
  cover property (@(posedge clk) disable iff (rst) late);
  // RETIREMENT
  // Every grant comes back as one push or one skip.
  logic [2:0] outstanding_reg;
  wire        retire = push_valid || push_skip;

  always_ff @(posedge clk) begin
    if (rst || flush) outstanding_reg <= 3'd0;
    else outstanding_reg <= outstanding_reg + 3'(rd_gnt) - 3'(retire);
  end

  a_inflight_count :
  assert property (@(posedge clk) disable iff (rst) inflight_reg == outstanding_reg);

  // READ ORDER
  // Within a frame the reads go up from index 0 by one.
  logic       last_valid_reg;
  logic [2:0] last_tag_reg;
  logic [8:0] last_index_reg;

  always_ff @(posedge clk) begin
    if (rst || flush) last_valid_reg <= 1'b0;
    else if (rd_gnt) last_valid_reg <= 1'b1;
    if (rd_gnt) begin
      last_tag_reg   <= rd_tag;
      last_index_reg <= rd_index;
    end
  end

  a_read_step :
  assert property (@(posedge clk) disable iff (rst) rd_gnt && (rd_index != 9'd0) |->
      last_valid_reg && (rd_tag == last_tag_reg) && (rd_index == last_index_reg + 9'd1));

  // TIME ORDER
  // The next entry pushed while none is followed must reach the head when the
  // entries ahead of it have left.
  logic        track_reg;
  logic [4:0]  ahead_reg;
  logic [61:0] track_entry_reg;
  wire         leave = head_valid && pop;

  always_ff @(posedge clk) begin
    if (rst || flush) begin
      track_reg <= 1'b0;
    end else if (!track_reg && push_valid) begin
      track_reg       <= 1'b1;
      ahead_reg       <= queued - 5'(leave);
      track_entry_reg <= push_entry;
    end else if (track_reg && leave) begin
      if (ahead_reg == 5'd0) track_reg <= 1'b0;
      else ahead_reg <= ahead_reg - 5'd1;
    end
  end

  a_track_inside :
  assert property (@(posedge clk) disable iff (rst || flush) track_reg |-> ahead_reg < queued);
  a_head_order :
  assert property (@(posedge clk) disable iff (rst || flush) track_reg && (ahead_reg == 5'd0) &&
      head_valid |-> head == track_entry_reg);

endmodule

module pk_brx_chk (
    input logic        clk,
    input logic        rst,
    input logic [ 2:0] tb_l0_tag,
    input logic [16:0] tb_l0_word,
    input logic        tb_l1_valid,
    input logic [ 2:0] tb_l1_tag,
    input logic [16:0] tb_l1_word,
    input logic        tb_slip,
    input logic [ 2:0] rd_gnt,
    input logic [ 2:0] late_gnt,
    input logic [ 2:0] push_valid,
    input logic [ 2:0] fire,
    input logic [ 2:0] fire_lane,
    input logic [ 1:0] brx_profile,
    input logic        brx_reset
);

  localparam int FRAME_WORDS = 100000;

  // ARBITRATION
  a_one_read :
  assert property (@(posedge clk) disable iff (rst) $onehot0(rd_gnt));
  a_one_late :
  assert property (@(posedge clk) disable iff (rst) $onehot0(late_gnt));
  a_one_push :
  assert property (@(posedge clk) disable iff (rst) $onehot0(push_valid));
  a_profile_with_reset :
  assert property (@(posedge clk) disable iff (rst) !brx_reset |-> brx_profile == 2'd0);
  a_lane_with_fire :
  assert property (@(posedge clk) disable iff (rst) (fire_lane & ~fire) == 3'd0);
  a_lane1_exists :
  assert property (@(posedge clk) disable iff (rst) (fire_lane != 3'd0) |-> tb_l1_valid);

  // ORDER
  // Strobes of one kind advance by at least two words until the next slip.
  logic [ 2:0] prev_tag  [3];
  logic [16:0] prev_word [3];
  logic [ 2:0] prev_seen;

  function automatic longint distance(logic [2:0] tag, logic [16:0] word, logic [2:0] ref_tag,
                                      logic [16:0] ref_word);
    logic   [2:0] frames;
    longint       whole;
    frames = tag - ref_tag;
    whole  = longint'(frames);
    if (whole >= 4) whole -= 8;
    distance = whole * FRAME_WORDS + longint'(word) - longint'(ref_word);
  endfunction

  for (genvar k = 0; k < 3; k++) begin : g_order
    wire [ 2:0] fire_tag = fire_lane[k] ? tb_l1_tag : tb_l0_tag;
    wire [16:0] fire_word = fire_lane[k] ? tb_l1_word : tb_l0_word;

    // Frame tags alias after 8 frames, so the spacing is checked only against
    // a strobe of the last two frames.
    logic [1:0] age;
    wire frame_start = (tb_l0_word == 17'd0) || (tb_l1_valid && (tb_l1_word == 17'd0));

    always_ff @(posedge clk) begin
      if (rst || tb_slip) prev_seen[k] <= 1'b0;
      else if (fire[k]) begin
        prev_seen[k] <= 1'b1;
        prev_tag[k]  <= fire_tag;
        prev_word[k] <= fire_word;
      end
      if (rst || fire[k]) age <= 2'd0;
      else if (frame_start && (age != 2'd3)) age <= age + 2'd1;
    end

    a_spacing :
    assert property (@(posedge clk) disable iff (rst) fire[k] && prev_seen[k] && (age < 2'd3)
        |-> distance(fire_tag, fire_word, prev_tag[k], prev_word[k]) >= 2);
  end

endmodule

bind pk_brx_queue pk_brx_queue_chk u_pk_brx_queue_chk (
    .clk          (clk),
    .rst          (rst),
    .flush        (flush),
    .rd_req       (rd_req),
    .rd_gnt       (rd_gnt),
    .push_valid   (push_valid),
    .fifo_in_ready(fifo_in_ready),
    .inflight_reg (inflight_reg),
    .reading_reg  (reading_reg),
    .index_reg    (index_reg),
    .count_reg    (count_reg),
    .hit          (hit),
    .late         (late),
    .push_skip    (push_skip),
    .rd_index     (rd_index),
    .rd_tag       (rd_tag),
    .push_entry   (push_entry),
    .queued       (5'(fifo_count) + 5'(head_valid_reg)),
    .head_valid   (head_valid_reg),
    .head         (head_reg),
    .pop          (pop)
);

bind pk_brx pk_brx_chk u_pk_brx_chk (
    .clk        (clk),
    .rst        (rst),
    .tb_l0_tag  (tb_l0_tag),
    .tb_l0_word (tb_l0_word),
    .tb_l1_valid(tb_l1_valid),
    .tb_l1_tag  (tb_l1_tag),
    .tb_l1_word (tb_l1_word),
    .tb_slip    (tb_slip),
    .rd_gnt     (rd_gnt),
    .late_gnt   (late_gnt),
    .push_valid (push_valid),
    .fire       (fire),
    .fire_lane  (fire_lane),
    .brx_profile(brx_profile),
    .brx_reset  (brx_reset)
);
