// Invariants of the strobe unit, bound to pk_brx and pk_brx_queue.
module pk_brx_queue_chk #(
    parameter int DEPTH = 16
) (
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
    input logic       pop,
    input logic       realign_lane_soon,
    input logic [2:0] align_tag_soon,
    input logic       drop_scan,
    input logic       head_live,
    input logic [3:0] rd_ptr,
    input logic [4:0] fifo_count,
    input logic [DEPTH-1:0] slot_valid,
    input logic [DEPTH-1:0] slot_pass_lane0,
    input logic [DEPTH-1:0] slot_pass_lane1,
    input logic [DEPTH-1:0] slot_on_lane0,
    input logic [DEPTH-1:0] slot_on_lane1,
    input logic [DEPTH:0] scan_pass_lane0,
    input logic [DEPTH:0] scan_pass_lane1,
    input logic [DEPTH:0] scan_on_lane0,
    input logic [DEPTH:0] scan_on_lane1,
    input logic [5:0] late_wait,
    input logic [4:0] late_add,
    input logic       hold,
    input logic [2:0] now_tag,
    input logic [7:0] slot_state,
    input logic [11:0] slot_tag,
    input logic [39:0] slot_bursts,
    input logic [2:0] frame_tag_reg,
    input logic       seek_skip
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

  // DELIVERED FRAMES
  // A frame that pk_map delivers unaborted owes this queue one read of each
  // of its bursts. A slip or reset cancels the debt, and a delivery in the
  // slip cycle or the cycle after it is not counted, because that frame is
  // not sent. The reader can be one frame past a delivered map only if it
  // skipped that frame before the map came.
  logic [1:0] seen_state_reg[4];
  logic [2:0] seen_tag_reg  [4];
  logic [3:0] owed_reg;
  logic [2:0] owed_tag_reg  [4];
  logic [9:0] owed_bursts_reg[4];

  wire frame_read = reading_reg && rd_gnt && (index_reg + 10'd1 == count_reg);

  for (genvar s = 0; s < 4; s++) begin : g_owed
    wire [1:0] state = slot_state[2*s+:2];
    wire [2:0] tag = slot_tag[3*s+:3];
    wire [9:0] bursts = slot_bursts[10*s+:10];
    wire       delivered = (state == 2'd2) && !hold && (bursts != 10'd0) &&
        ((seen_state_reg[s] != 2'd2) || (seen_tag_reg[s] != tag));
    wire       held = (state == 2'd2) && (tag == owed_tag_reg[s]);
    wire       paid = frame_read && (frame_tag_reg == owed_tag_reg[s]);

    always_ff @(posedge clk) begin
      if (rst) begin
        seen_state_reg[s] <= 2'd0;
        seen_tag_reg[s]   <= 3'd0;
      end else begin
        seen_state_reg[s] <= state;
        seen_tag_reg[s]   <= tag;
      end
      if (rst || flush) owed_reg[s] <= 1'b0;
      else if (delivered) owed_reg[s] <= 1'b1;
      else if (paid) owed_reg[s] <= 1'b0;
      if (delivered) begin
        owed_tag_reg[s]    <= tag;
        owed_bursts_reg[s] <= bursts;
      end
    end

    a_delivered_not_passed :
    assert property (@(posedge clk) disable iff (rst || flush)
        delivered |-> (3'(frame_tag_reg - tag) != 3'd1))
    else $error("frame tag %0d delivered with %0d bursts in frame tag %0d, reader already at %0d",
                tag, bursts, now_tag, frame_tag_reg);
    a_delivered_not_skipped :
    assert property (@(posedge clk) disable iff (rst || flush)
        owed_reg[s] && seek_skip |-> frame_tag_reg != owed_tag_reg[s])
    else $error("frame tag %0d delivered with %0d bursts skipped in frame tag %0d",
                owed_tag_reg[s], owed_bursts_reg[s], now_tag);
    a_delivered_read :
    assert property (@(posedge clk) disable iff (rst || flush || hold)
        owed_reg[s] |-> held)
    else $error("frame tag %0d delivered with %0d bursts left the ring in frame tag %0d, unread",
                owed_tag_reg[s], owed_bursts_reg[s], now_tag);
  end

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
  // Entries leave from the front of the queue, through the head or, at the
  // realign of a first alignment, straight from the FIFO. An entry is
  // numbered by the pushes before it, and the entries that have left are the
  // pushes less the entries queued, so the entry is at the front when as many
  // have left as were pushed before it, and a valid head then holds it.
  logic [ 5:0] pushed_reg;
  logic [ 5:0] left_prev_reg;
  logic        track_reg;
  logic [ 5:0] track_seq_reg;
  logic [61:0] track_entry_reg;
  wire  [ 5:0] left_count = pushed_reg - 6'(queued);
  wire  [ 5:0] ahead = track_seq_reg - left_count;  // negative once the entry has left

  always_ff @(posedge clk) begin
    if (rst || flush) begin
      pushed_reg    <= 6'd0;
      left_prev_reg <= 6'd0;
      track_reg     <= 1'b0;
    end else begin
      pushed_reg    <= pushed_reg + 6'(push_valid);
      left_prev_reg <= left_count;
      if (!track_reg && push_valid) begin
        track_reg       <= 1'b1;
        track_seq_reg   <= pushed_reg;
        track_entry_reg <= push_entry;
      end else if (track_reg && ahead[5]) begin
        track_reg <= 1'b0;
      end
    end
  end

  // The valid bits of the FIFO slots are the slots from the read pointer on,
  // as many as the count.
  function automatic logic [DEPTH-1:0] valid_slots(logic [3:0] ptr, logic [4:0] count);
    for (int k = 0; k < DEPTH; k++)
      valid_slots[(int'(ptr)+k)%DEPTH] = (k < int'(count));
  endfunction

  a_slot_valid :
  assert property (@(posedge clk) disable iff (rst || flush)
      slot_valid == valid_slots(rd_ptr, fifo_count));
  a_queue_size :
  assert property (@(posedge clk) disable iff (rst || flush) queued <= 5'(DEPTH + 1));
  a_left_forward :
  assert property (@(posedge clk) disable iff (rst || flush)
      6'(left_count - left_prev_reg) <= 6'(DEPTH + 1));
  a_head_order :
  assert property (@(posedge clk) disable iff (rst || flush) track_reg && (ahead == 6'd0) &&
      head_valid |-> head == track_entry_reg);

  // REALIGN OF A FIRST ALIGNMENT
  // Only the first alignment after reset realigns without a slip, so the
  // scan of the strobe cycle runs once. Its late count of at most DEPTH + 1
  // and the late heads a queue drops while the other queues hold the count
  // grant keep the count well inside its six bits.
  logic scanned_reg;

  always_ff @(posedge clk) begin
    if (rst) scanned_reg <= 1'b0;
    else if (drop_scan) scanned_reg <= 1'b1;
  end

  a_scan_once :
  assert property (@(posedge clk) disable iff (rst) drop_scan |-> !scanned_reg);
  a_late_wait_room :
  assert property (@(posedge clk) disable iff (rst) late_wait < 6'd32);

  // The entries that leave at the realign, the passed ones and the one on the
  // word of the realign cycle, are a front run of the queue in time order, so
  // the one entry that stays next to one that leaves gives the new read
  // pointer. The head comes first.
  function automatic logic front_run(logic live, logic [DEPTH:0] scan_pass,
                                     logic [DEPTH:0] scan_on, logic [DEPTH-1:0] pass,
                                     logic [DEPTH-1:0] on, logic [3:0] ptr, logic [4:0] count);
    logic stopped;
    logic leaves;
    int   ons;
    stopped = live && !scan_pass[DEPTH] && !scan_on[DEPTH];
    ons     = int'(live && scan_on[DEPTH]);
    if (live && scan_on[DEPTH]) stopped = 1'b1;
    front_run = 1'b1;
    for (int k = 0; k < DEPTH; k++) begin
      if (k < int'(count)) begin
        leaves = pass[(int'(ptr)+k)%DEPTH] || on[(int'(ptr)+k)%DEPTH];
        if (leaves && stopped) front_run = 1'b0;
        if (on[(int'(ptr)+k)%DEPTH]) begin
          ons++;
          stopped = 1'b1;
        end
        if (!leaves) stopped = 1'b1;
      end
    end
    if (ons > 1) front_run = 1'b0;
  endfunction

  a_front_run :
  assert property (@(posedge clk) disable iff (rst) drop_scan |-> (realign_lane_soon ?
      front_run(head_live, scan_pass_lane1, scan_on_lane1, slot_pass_lane1, slot_on_lane1,
                rd_ptr, fifo_count) :
      front_run(head_live, scan_pass_lane0, scan_on_lane0, slot_pass_lane0, slot_on_lane0,
                rd_ptr, fifo_count)));

  // BOUND
  // The scan sees only queued entries. It is enough when every strobe up to
  // the word of the realign cycle is in the queue (head and FIFO) in the
  // strobe cycle, none of them still a read in flight or unread in the ring.
  // Then no entry pushed from the strobe cycle on lies at or before that
  // word, which is checked until a slip or for WATCH cycles, well past the
  // last read that the queue depth lets run ahead of the realign.
  localparam int WATCH = 1024;

  function automatic logic at_or_before(logic [61:0] entry, logic [2:0] align_tag, logic lane);
    logic [2:0] rel;
    rel = entry[19:17] - align_tag;
    at_or_before = rel[2] || ((rel == 3'd0) && (entry[16:0] <= (lane ? 17'd1 : 17'd2)));
  endfunction

  logic        watch_reg;
  logic [ 2:0] watch_tag_reg;
  logic        watch_lane_reg;
  logic [10:0] watch_left_reg;

  always_ff @(posedge clk) begin
    if (rst || flush) watch_reg <= 1'b0;
    else if (drop_scan) begin
      watch_reg      <= 1'b1;
      watch_tag_reg  <= align_tag_soon;
      watch_lane_reg <= realign_lane_soon;
      watch_left_reg <= 11'(WATCH);
    end else if (watch_reg) begin
      if (watch_left_reg == 11'd0) watch_reg <= 1'b0;
      watch_left_reg <= watch_left_reg - 11'd1;
    end
  end

  a_realign_queued :
  assert property (@(posedge clk) disable iff (rst) drop_scan && push_valid |->
      !at_or_before(push_entry, align_tag_soon, realign_lane_soon));
  a_realign_queued_after :
  assert property (@(posedge clk) disable iff (rst || flush) watch_reg && push_valid |->
      !at_or_before(push_entry, watch_tag_reg, watch_lane_reg));

  // Two or more passed entries of one queue leave at one realign.
  c_brx_realign_passed :
  cover property (@(posedge clk) disable iff (rst) late_add >= 5'd2);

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

bind pk_brx_queue pk_brx_queue_chk #(
    .DEPTH(DEPTH)
) u_pk_brx_queue_chk (
    .clk              (clk),
    .rst              (rst),
    .flush            (flush),
    .rd_req           (rd_req),
    .rd_gnt           (rd_gnt),
    .push_valid       (push_valid),
    .fifo_in_ready    (fifo_in_ready),
    .inflight_reg     (inflight_reg),
    .reading_reg      (reading_reg),
    .index_reg        (index_reg),
    .count_reg        (count_reg),
    .hit              (hit),
    .late             (late),
    .push_skip        (push_skip),
    .rd_index         (rd_index),
    .rd_tag           (rd_tag),
    .push_entry       (push_entry),
    .queued           (5'(fifo_count) + 5'(head_valid_reg)),
    .head_valid       (head_valid_reg),
    .head             (head_reg),
    .pop              (pop),
    .realign_lane_soon(realign_lane_soon),
    .align_tag_soon   (align_tag_soon),
    .drop_scan        (drop_scan),
    .head_live        (head_live),
    .rd_ptr           (4'(fifo_rd_ptr_reg)),
    .fifo_count       (5'(fifo_count_reg)),
    .slot_valid       (slot_valid_reg),
    .slot_pass_lane0  (slot_pass_lane0),
    .slot_pass_lane1  (slot_pass_lane1),
    .slot_on_lane0    (slot_on_lane0),
    .slot_on_lane1    (slot_on_lane1),
    .scan_pass_lane0  (scan_pass_lane0),
    .scan_pass_lane1  (scan_pass_lane1),
    .scan_on_lane0    (scan_on_lane0),
    .scan_on_lane1    (scan_on_lane1),
    .late_wait        (6'(late_wait_reg)),
    .late_add         (5'(late_add)),
    .hold             (hold),
    .now_tag          (now_tag),
    .slot_state       (slot_state),
    .slot_tag         (slot_tag),
    .slot_bursts      (slot_bursts),
    .frame_tag_reg    (frame_tag_reg),
    .seek_skip        (seek_skip)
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
