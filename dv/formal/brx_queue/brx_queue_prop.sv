`include "pk_defs.vh"

module brx_queue_prop (
    input wire                  clk,
    input wire                  rst,
    input wire                  flush,
    input wire                  hold,
    input wire [ `PK_TAG_W-1:0] restart_tag,
    input wire [ `PK_TAG_W-1:0] now_tag,
    input wire [           7:0] slot_state,
    input wire [          11:0] slot_tag,
    input wire [          39:0] slot_bursts,
    input wire                  rd_gnt,
    input wire                  push_valid,
    input wire                  push_skip,
    input wire [          61:0] push_entry,
    input wire [ `PK_TAG_W-1:0] fly_tag,
    input wire [`PK_WORD_W-1:0] fly_word,
    input wire                  fly_two,
    input wire                  realign,
    input wire                  realign_lane,
    input wire [ `PK_TAG_W-1:0] align_tag,
    input wire                  realign_soon,
    input wire                  realign_lane_soon,
    input wire [ `PK_TAG_W-1:0] align_tag_soon,
    input wire                  slip_soon,
    input wire                  late_gnt,
    input wire                  pick
);
  localparam integer DEPTH = 4;
  localparam integer E_PROF = 60;

  wire                  rd_req;
  wire [           1:0] rd_slot;
  wire [           8:0] rd_index;
  wire [ `PK_TAG_W-1:0] rd_tag;
  wire                  late_req;
  wire                  fire;
  wire                  fire_lane;
  wire [`PK_PROF_W-1:0] fire_profile;

  pk_brx_queue #(
      .DEPTH(DEPTH)
  ) dut (
      .clk         (clk),
      .rst         (rst),
      .flush       (flush),
      .hold        (hold),
      .restart_tag (restart_tag),
      .now_tag     (now_tag),
      .slot_state  (slot_state),
      .slot_tag    (slot_tag),
      .slot_bursts (slot_bursts),
      .rd_req      (rd_req),
      .rd_slot     (rd_slot),
      .rd_index    (rd_index),
      .rd_tag      (rd_tag),
      .rd_gnt      (rd_gnt),
      .push_valid  (push_valid),
      .push_skip   (push_skip),
      .push_entry  (push_entry),
      .fly_tag     (fly_tag),
      .fly_word    (fly_word),
      .fly_two     (fly_two),
      .realign     (realign),
      .realign_lane(realign_lane),
      .align_tag   (align_tag),
      .realign_soon     (realign_soon),
      .realign_lane_soon(realign_lane_soon),
      .align_tag_soon   (align_tag_soon),
      .slip_soon        (slip_soon),
      .late_req    (late_req),
      .late_gnt    (late_gnt),
      .fire        (fire),
      .fire_lane   (fire_lane),
      .fire_profile(fire_profile)
  );

  // READS IN FLIGHT
  // Every grant comes back a cycle or more later as one push or one skip.
  reg  [2:0] outstanding_reg;
  wire       retire = push_valid || push_skip;

  always @(posedge clk) begin
    if (rst || flush) outstanding_reg <= 3'd0;
    else outstanding_reg <= outstanding_reg + rd_gnt - retire;
  end

  // READ ORDER
  // Within a frame the reads go up from index 0 by one. Tags repeat after
  // eight frames, so a read at index 0 may keep the tag of the last one.
  reg                 last_valid_reg;
  reg [`PK_TAG_W-1:0] last_tag_reg;
  reg [          8:0] last_index_reg;

  always @(posedge clk) begin
    if (rst || flush) last_valid_reg <= 1'b0;
    else if (rd_gnt) last_valid_reg <= 1'b1;
    if (rd_gnt) begin
      last_tag_reg   <= rd_tag;
      last_index_reg <= rd_index;
    end
  end

  // MARKED ENTRY
  // The top profile bit is set in one push, chosen freely. Entries leave from
  // the front of the queue, through the head or, at a realign, straight from
  // the FIFO, so the entries that have left are the pushes less the entries
  // queued. The marked entry is at the front when as many have left as were
  // pushed before it, and a valid head then holds it.
  wire [2:0] queued = dut.fifo_count + dut.head_valid_reg;
  reg  [3:0] pushed_reg;
  reg  [3:0] left_prev_reg;
  reg        left_prev_valid_reg;
  reg        track_reg;
  reg  [3:0] track_seq_reg;
  wire [3:0] left_count = pushed_reg - queued;
  wire [3:0] ahead = track_seq_reg - left_count;  // negative once the entry has left
  wire [3:0] left_step = left_count - left_prev_reg;
  wire       mark = push_valid && !track_reg && pick;

  always @(posedge clk) begin
    if (rst || flush) begin
      pushed_reg          <= 4'd0;
      left_prev_reg       <= 4'd0;
      left_prev_valid_reg <= 1'b0;
      track_reg           <= 1'b0;
      track_seq_reg       <= 4'd0;
    end else begin
      pushed_reg          <= pushed_reg + push_valid;
      left_prev_reg       <= left_count;
      left_prev_valid_reg <= 1'b1;
      if (mark) begin
        track_reg     <= 1'b1;
        track_seq_reg <= pushed_reg;
      end else if (track_reg && ahead[3]) begin
        track_reg <= 1'b0;
      end
    end
  end

  // FRONT RUN
  // In queue order, from the head: no entry leaves at a realign after one
  // that stays, and at most one is on the realign word.
  reg             front_run_lane0;
  reg             front_run_lane1;
  reg             stopped_lane0;
  reg             stopped_lane1;
  reg [DEPTH-1:0] valid_slots;
  reg [      1:0] slot;
  integer         k;

  always @(*) begin
    stopped_lane0   = dut.head_live & ~dut.scan_pass_lane0[DEPTH];
    stopped_lane1   = dut.head_live & ~dut.scan_pass_lane1[DEPTH];
    front_run_lane0 = 1'b1;
    front_run_lane1 = 1'b1;
    valid_slots     = {DEPTH{1'b0}};
    for (k = 0; k < DEPTH; k = k + 1) begin
      slot = dut.fifo_rd_ptr_reg + k;
      valid_slots[slot] = (k < dut.fifo_count_reg);
      if (k < dut.fifo_count_reg) begin
        if (stopped_lane0 && (dut.scan_pass_lane0[slot] || dut.scan_on_lane0[slot]))
          front_run_lane0 = 1'b0;
        if (stopped_lane1 && (dut.scan_pass_lane1[slot] || dut.scan_on_lane1[slot]))
          front_run_lane1 = 1'b0;
        if (!dut.scan_pass_lane0[slot]) stopped_lane0 = 1'b1;
        if (!dut.scan_pass_lane1[slot]) stopped_lane1 = 1'b1;
      end
    end
  end

  // PROPERTIES
  reg started_reg = 1'b0;

  always @(posedge clk) started_reg <= 1'b1;

  always @(*) begin
    if (!started_reg) assume (rst);
    assume (!(push_valid && push_skip));
    if (rd_gnt) assume (rd_req);
    if (retire) assume (outstanding_reg != 3'd0);
    assume (push_entry[E_PROF+1] == mark);
    // Strobes of one kind are in time order (commit check), so the entries
    // that the new time has passed, and the one on the realign word, are a
    // front run of the queue.
    if (realign_soon && !slip_soon && !hold) assume (front_run_lane0 && front_run_lane1);
    if (started_reg && !rst) begin
      assert (dut.inflight_reg == outstanding_reg);
      if (push_valid) assert (dut.fifo_in_ready);
      if (rd_gnt && (rd_index != 9'd0))
        assert (last_valid_reg && (rd_tag == last_tag_reg) && (rd_index == last_index_reg + 9'd1));
      assert (queued <= DEPTH + 1);
      assert (dut.slot_valid_reg == valid_slots);
      if (left_prev_valid_reg && !flush) assert (left_step <= DEPTH + 1);
      if (dut.head_valid_reg)
        assert (dut.head_reg[E_PROF+1] == (track_reg && (ahead == 4'd0)));
    end
  end
endmodule
