// Frame ring of map records and burst descriptors, and the map serializer.
`include "pk_defs.vh"

module pk_map (
    input  wire                    clk,
    input  wire                    rst,
    input  wire                    sys_ready,
    input  wire [ `PK_FRAME_W-1:0] tb_frame,
    input  wire [   `PK_TAG_W-1:0] tb_l0_tag,
    input  wire [  `PK_WORD_W-1:0] tb_l0_word,
    input  wire                    tb_deadline,
    input  wire                    tb_slip,
    input  wire [            17:0] cfg_abort_lead,
    input  wire                    map_open,
    input  wire [   `PK_TAG_W-1:0] map_tag,
    input  wire [ `PK_FRAME_W-1:0] map_frame,
    input  wire                    map_close,
    input  wire                    rec_valid,
    input  wire [`PK_STREAM_W-1:0] rec_data,
    input  wire                    burst_valid,
    input  wire [ `PK_BURST_W-1:0] burst_data,
    output wire                    m_map_tvalid,
    input  wire                    m_map_tready,
    output wire [`PK_STREAM_W-1:0] m_map_tdata,
    output wire                    m_map_tlast,
    input  wire                    ring_rd_en,
    input  wire [             1:0] ring_rd_slot,
    input  wire [             8:0] ring_rd_index,
    output wire [ `PK_BURST_W-1:0] ring_rd_data,
    input  wire                    stat_ring_rd_en,
    input  wire [             1:0] stat_ring_rd_slot,
    input  wire [             9:0] stat_ring_rd_index,
    output wire                    stat_ring_rd_gnt,
    output wire [            63:0] stat_ring_rd_data,
    output wire [             7:0] slot_state,
    output wire [            11:0] slot_tag,
    output wire [            39:0] slot_bursts,
    output wire                    done_valid,
    output wire [   `PK_TAG_W-1:0] done_tag,
    output wire                    done_aborted,
    output wire                    map_init_done,
    output wire                    ev_sent,
    output wire                    ev_abort,
    output wire                    ev_deadline
);

  // SLOT STATES
  localparam [1:0] SL_EMPTY = 2'd0;
  localparam [1:0] SL_PLANNED = 2'd1;
  localparam [1:0] SL_SENT = 2'd2;
  localparam [1:0] SL_DEAD = 2'd3;

  // SERIALIZER STATES
  localparam [2:0] T_IDLE = 3'd0;
  localparam [2:0] T_HDR = 3'd1;
  localparam [2:0] T_BODY = 3'd2;
  localparam [2:0] T_TRL = 3'd3;
  localparam [2:0] T_LAST = 3'd4;

  localparam [17:0] ONE_FRAME = `PK_FRAME_WORDS;
  localparam [17:0] TWO_FRAMES = 2 * `PK_FRAME_WORDS;

  // SLOT TABLE
  reg [1:0] state_reg[0:3];
  reg [`PK_TAG_W-1:0] tag_reg[0:3];
  reg [`PK_FRAME_W-1:0] frame_reg[0:3];
  reg [9:0] bursts_reg[0:3];
  reg [10:0] recs_reg[0:3];
  reg [3:0] closed_reg;
  reg [3:0] queued_reg;
  reg [3:0] behind_reg;  // frame two or more behind tb_frame, one cycle late
  reg [`PK_TAG_W-1:0] abort_tag_reg[0:3];
  reg [`PK_WORD_W-1:0] abort_word_reg[0:3];

  // WRITE SIDE
  reg [1:0] wr_slot_reg;
  reg [10:0] wr_rec_reg;
  reg [9:0] wr_burst_reg;
  reg init_done_reg;

  wire [1:0] open_slot = map_tag[1:0];
  wire [`PK_TAG_W-1:0] abort_tag_next = map_tag - ((cfg_abort_lead > ONE_FRAME) ? 3'd2 : 3'd1);
  wire [17:0] abort_word_next = ((cfg_abort_lead > ONE_FRAME) ? TWO_FRAMES : ONE_FRAME) - cfg_abort_lead;

  // SEND QUEUE, IN FRAME ORDER
  reg [1:0] queue_reg[0:3];
  reg [1:0] q_wr_reg;
  reg [1:0] q_rd_reg;
  reg [2:0] q_count_reg;

  // SERIALIZER
  reg [2:0] ser_state_reg;
  reg [1:0] ser_slot_reg;
  reg ser_abort_reg;
  reg [8:0] rd_row_reg;
  reg [10:0] sent_reg;
  reg [31:0] crc_reg;
  reg out_valid_reg;
  reg [63:0] out_data_reg;
  reg out_last_reg;

  // ROW BUFFERS, BY ROW PARITY
  reg [255:0] row_data_reg[0:1];
  reg [1:0] row_full_reg;
  reg row_flight_reg;
  reg row_flight_buf_reg;

  // EVENTS
  reg done_valid_reg;
  reg [`PK_TAG_W-1:0] done_tag_reg;
  reg done_aborted_reg;
  reg ev_sent_reg;
  reg ev_abort_reg;
  reg ev_deadline_reg;

  // ABORT POINT OF THE QUEUE HEAD
  reg [1:0] hit_slot_reg;
  reg abort_hit_reg;

  wire [1:0] head_slot = queue_reg[q_rd_reg];
  wire [`PK_TAG_W-1:0] head_tag_diff = tb_l0_tag - abort_tag_reg[head_slot];
  wire head_reached = (head_tag_diff == 3'd0) ? (tb_l0_word >= abort_word_reg[head_slot]) :
      (head_tag_diff <= 3'd3);
  wire hit_ok = (hit_slot_reg == head_slot);

  always @(posedge clk) begin
    if (rst) begin
      hit_slot_reg  <= 2'd0;
      abort_hit_reg <= 1'b0;
    end else begin
      hit_slot_reg  <= head_slot;
      abort_hit_reg <= (q_count_reg != 3'd0) && head_reached;
    end
  end

  wire load_ok = !out_valid_reg || m_map_tready;
  wire out_taken = out_valid_reg && m_map_tready;
  wire ser_dead = (state_reg[ser_slot_reg] == SL_DEAD);
  wire abort_now = (abort_hit_reg && hit_ok) || ser_dead;
  wire head_ready = (q_count_reg != 3'd0) && sys_ready && hit_ok;
  wire head_abort = abort_hit_reg || (state_reg[head_slot] == SL_DEAD);

  wire body_active = (ser_state_reg == T_BODY) && !abort_now;

  wire [10:0] ser_recs = recs_reg[ser_slot_reg];

  // ROWS TO READ
  wire ser_idle = (ser_state_reg == T_IDLE);
  wire [1:0] rd_slot = ser_idle ? head_slot : ser_slot_reg;
  wire [10:0] rd_recs = recs_reg[rd_slot];
  wire [8:0] rows_ready = rd_recs[10:2] + {8'd0, |rd_recs[1:0]};

  // Row 0 is read in the cycle the map starts, so that the first record
  // follows the header at full tready.
  wire rd_start = ser_idle && head_ready && !head_abort && closed_reg[head_slot];
  wire rd_run = ((ser_state_reg == T_BODY) || ((ser_state_reg == T_HDR) && !ser_abort_reg)) &&
      !abort_now;
  wire rd_phase = rd_start || rd_run;
  wire rd_buf = rd_row_reg[0];
  wire rd_buf_busy = row_full_reg[rd_buf] || (row_flight_reg && (row_flight_buf_reg == rd_buf));
  wire rd_want = rd_phase && (rd_row_reg < rows_ready) && !rd_buf_busy;

  wire head_buf = sent_reg[2];
  wire [255:0] head_row = row_data_reg[head_buf];
  wire [63:0] head_rec = head_row[64*sent_reg[1:0]+:64];
  wire rec_last = (sent_reg + 1'b1 == ser_recs);
  wire body_load = body_active && load_ok && row_full_reg[head_buf];
  wire body_empty = (sent_reg == ser_recs);
  wire hdr_load = (ser_state_reg == T_HDR) && load_ok;
  wire trl_load = (ser_state_reg == T_TRL) && load_ok;
  wire finish = (ser_state_reg == T_LAST) && out_taken;

  // A trailer taken in the cycle of a slip ends a frame that the slip discards.
  wire end_dead = out_data_reg[`PK_REC_ABORT] || ser_dead || tb_slip;

  wire flush = (ser_state_reg == T_BODY) && abort_now;

  wire [63:0] hdr_beat = {`PK_RT_HEADER, 28'd0, frame_reg[ser_slot_reg]};
  // The CRC input is chosen by the state alone, so m_map_tready only gates the
  // register write and stays out of the XOR tree.
  wire hdr_state = (ser_state_reg == T_HDR);
  wire [63:0] crc_beat = hdr_state ? hdr_beat : head_rec;
  wire [31:0] crc_base = hdr_state ? 32'hFFFF_FFFF : crc_reg;
  wire [31:0] crc_next;
  wire trl_abort = ser_abort_reg || abort_now;

  pk_map_crc u_crc (
      .crc_in(crc_base),
      .data(crc_beat),
      .crc_out(crc_next)
  );

  // RECORD GATHER
  wire [1:0] rec_lane = wr_rec_reg[1:0];
  wire rec_row_write = (rec_valid && ((rec_lane == 2'd3) || map_close)) ||
      (map_close && (rec_lane != 2'd0));
  reg [63:0] rec_gather_reg[0:2];
  wire [255:0] rec_row;

  genvar l;
  generate
    for (l = 0; l < 3; l = l + 1) begin : g_rec_lane
      assign rec_row[64*l+:64] = (rec_valid && (rec_lane == l)) ? rec_data : rec_gather_reg[l];
    end
  endgenerate

  assign rec_row[255:192] = rec_data;

  always @(posedge clk) begin
    if (rec_valid && (rec_lane != 2'd3)) begin
      rec_gather_reg[rec_lane] <= rec_data;
    end
  end

  // BURST GATHER
  wire burst_lane = wr_burst_reg[0];
  wire burst_row_write = (burst_valid && (burst_lane || map_close)) || (map_close && burst_lane);
  reg [`PK_BURST_W-1:0] burst_gather_reg;
  wire [`PK_BURST_W-1:0] burst_low = (burst_valid && !burst_lane) ? burst_data : burst_gather_reg;
  wire [255:0] burst_row = {{(256 - 2 * `PK_BURST_W) {1'b0}}, burst_data, burst_low};

  always @(posedge clk) begin
    if (burst_valid && !burst_lane) begin
      burst_gather_reg <= burst_data;
    end
  end

  // RECORD RING PORT
  // One read a cycle, the serializer first. The statistics reader takes the
  // cycles left over, and a row write to the same slot holds either reader.
  wire rec_clash = rec_row_write && (wr_slot_reg == rd_slot);
  wire rd_issue = rd_want && !rec_clash;
  wire stat_clash = rec_row_write && (wr_slot_reg == stat_ring_rd_slot);
  wire stat_gnt = stat_ring_rd_en && !rd_issue && !stat_clash;
  wire rec_rd = rd_issue || stat_gnt;
  wire [1:0] rec_rd_slot = rd_issue ? rd_slot : stat_ring_rd_slot;
  wire [7:0] rec_rd_row = rd_issue ? rd_row_reg[7:0] : stat_ring_rd_index[9:2];

  reg [1:0] rec_back_slot_reg;
  reg stat_flight_reg;
  reg [1:0] stat_lane_reg;
  reg [63:0] stat_data_reg;

  wire [1023:0] rec_rd_all;
  wire [255:0] rec_back = rec_rd_all[256*rec_back_slot_reg+:256];

  // BURST RING PORT
  // pk_brx reads delivered slots only, so its reads never meet a row write.
  reg [1:0] burst_back_slot_reg;
  reg burst_back_half_reg;
  reg burst_flight_reg;
  reg [`PK_BURST_W-1:0] burst_data_reg;

  wire [1023:0] burst_rd_all;
  wire [2*`PK_BURST_W-1:0] burst_back = burst_rd_all[256*burst_back_slot_reg+:2*`PK_BURST_W];

  // RING MACROS
  // One fakeram7_256x256 per slot and ring. The area pick of pk_ram_1p would
  // take two fakeram_256x128 per slot for almost the same area, so the tiles
  // are placed here to keep eight macros.
  genvar m;
  generate
    for (m = 0; m < 4; m = m + 1) begin : g_ring
      wire rec_we = rec_row_write && (wr_slot_reg == m);
      wire rec_ce = rec_we || (rec_rd && (rec_rd_slot == m));
      wire burst_we = burst_row_write && (wr_slot_reg == m);
      wire burst_ce = burst_we || (ring_rd_en && (ring_rd_slot == m));

      pk_ram_tile_1p #(
          .KIND(2),
          .TAW (8),
          .TW  (256)
      ) u_rec_ram (
          .clk  (clk),
          .ce   (rec_ce),
          .we   (rec_we),
          .addr (rec_we ? wr_rec_reg[9:2] : rec_rd_row),
          .wdata(rec_row),
          .rdata(rec_rd_all[256*m+:256])
      );

      pk_ram_tile_1p #(
          .KIND(2),
          .TAW (8),
          .TW  (256)
      ) u_burst_ram (
          .clk  (clk),
          .ce   (burst_ce),
          .we   (burst_we),
          .addr (burst_we ? wr_burst_reg[8:1] : ring_rd_index[8:1]),
          .wdata(burst_row),
          .rdata(burst_rd_all[256*m+:256])
      );
    end
  endgenerate

  // READ RETURN
  // The macro output is valid only in the cycle after the read, so each
  // reader registers its part of the row there.
  always @(posedge clk) begin
    if (rst) begin
      stat_flight_reg  <= 1'b0;
      burst_flight_reg <= 1'b0;
    end else begin
      stat_flight_reg  <= stat_gnt;
      burst_flight_reg <= ring_rd_en;
    end
  end

  always @(posedge clk) begin
    if (rec_rd) begin
      rec_back_slot_reg <= rec_rd_slot;
    end
    if (stat_gnt) begin
      stat_lane_reg <= stat_ring_rd_index[1:0];
    end
    if (stat_flight_reg) begin
      stat_data_reg <= rec_back[64*stat_lane_reg+:64];
    end
    if (ring_rd_en) begin
      burst_back_slot_reg <= ring_rd_slot;
      burst_back_half_reg <= ring_rd_index[0];
    end
    if (burst_flight_reg) begin
      burst_data_reg <= burst_back_half_reg ? burst_back[2*`PK_BURST_W-1:`PK_BURST_W] :
          burst_back[`PK_BURST_W-1:0];
    end
  end

  assign stat_ring_rd_gnt = stat_gnt;
  assign stat_ring_rd_data = stat_data_reg;
  assign ring_rd_data = burst_data_reg;

  // WRITE POINTERS
  always @(posedge clk) begin
    if (rst) begin
      wr_slot_reg <= 2'd0;
      wr_rec_reg <= 11'd0;
      wr_burst_reg <= 10'd0;
      init_done_reg <= 1'b0;
    end else begin
      init_done_reg <= 1'b1;
      if (map_open) begin
        wr_slot_reg  <= open_slot;
        wr_rec_reg   <= 11'd0;
        wr_burst_reg <= 10'd0;
      end else begin
        if (rec_valid) begin
          wr_rec_reg <= wr_rec_reg + 1'b1;
        end
        if (burst_valid) begin
          wr_burst_reg <= wr_burst_reg + 1'b1;
        end
      end
    end
  end

  // SLOT TABLE
  // A slot out of the send queue is freed in any cycle in which its frame is
  // two or more behind tb_frame, as a realign leaves a frame without cycle 0.
  // A burst of slips can take tb_frame many frames past a queued or dead-opened
  // map, which its 3-bit tag cannot tell from a map ahead, so the full frame
  // numbers are compared, one cycle late. The tag covers the cycle in which the
  // distance reaches 2, because tb_frame steps by one at most in a cycle.
  wire [3:0] stale;
  wire [3:0] behind_next;

  genvar t;
  generate
    for (t = 0; t < 4; t = t + 1) begin : g_stale
      wire [  `PK_TAG_W-1:0] tag_behind = tb_frame[`PK_TAG_W-1:0] - tag_reg[t];
      wire [`PK_FRAME_W-1:0] frame_behind = tb_frame - frame_reg[t];
      assign stale[t] = behind_reg[t] || (tag_behind == 3'd2);
      assign behind_next[t] = (state_reg[t] != SL_EMPTY) && !frame_behind[`PK_FRAME_W-1] &&
          (frame_behind[`PK_FRAME_W-2:0] >= 2);
    end
  endgenerate

  wire [1:0] dl_slot = tb_frame[1:0] + 2'd2;
  wire [`PK_TAG_W-1:0] dl_tag = tb_frame[`PK_TAG_W-1:0] + 3'd2;
  wire abort_start = (ser_state_reg == T_IDLE) && head_ready && head_abort;

  // OPEN DECISION
  // pk_brx_queue skips frame T once tb_frame is T - 1 or later and no live
  // map of T is in the ring. A map is therefore opened live only while
  // tb_frame is T - 3 or T - 2, and dead otherwise, from the same frame count
  // in the same cycle, so the two units never decide differently.
  wire [`PK_TAG_W-1:0] open_rel = map_tag - tb_frame[`PK_TAG_W-1:0];
  wire open_live = (open_rel == 3'd2) || (open_rel == 3'd3);

  integer s;
  always @(posedge clk) begin
    if (rst) begin
      for (s = 0; s < 4; s = s + 1) begin
        state_reg[s] <= SL_EMPTY;
        tag_reg[s] <= {`PK_TAG_W{1'b0}};
        bursts_reg[s] <= 10'd0;
        recs_reg[s] <= 11'd0;
        abort_tag_reg[s] <= {`PK_TAG_W{1'b0}};
        abort_word_reg[s] <= {`PK_WORD_W{1'b0}};
      end
      closed_reg <= 4'd0;
      queued_reg <= 4'd0;
      behind_reg <= 4'd0;
    end else begin
      behind_reg <= behind_next;

      // Free after the slip marking, so a slip cycle frees as well.
      for (s = 0; s < 4; s = s + 1) begin
        if (tb_slip && (state_reg[s] == SL_PLANNED || state_reg[s] == SL_SENT)) begin
          state_reg[s] <= SL_DEAD;
        end
        if (stale[s] && !queued_reg[s]) begin
          state_reg[s] <= SL_EMPTY;
        end
      end

      if (abort_start || flush) begin
        state_reg[abort_start?head_slot : ser_slot_reg] <= SL_DEAD;
      end

      if (finish) begin
        queued_reg[ser_slot_reg] <= 1'b0;
        state_reg[ser_slot_reg]  <= end_dead ? SL_DEAD : SL_SENT;
      end

      if (burst_valid) begin
        bursts_reg[wr_slot_reg] <= wr_burst_reg + 1'b1;
      end

      if (map_close) begin
        closed_reg[wr_slot_reg] <= 1'b1;
        recs_reg[wr_slot_reg]   <= wr_rec_reg + {10'd0, rec_valid};
      end

      if (map_open) begin
        state_reg[open_slot] <= open_live ? SL_PLANNED : SL_DEAD;
        tag_reg[open_slot] <= map_tag;
        bursts_reg[open_slot] <= 10'd0;
        recs_reg[open_slot] <= 11'd0;
        closed_reg[open_slot] <= 1'b0;
        queued_reg[open_slot] <= 1'b1;
        behind_reg[open_slot] <= 1'b0;
        abort_tag_reg[open_slot] <= abort_tag_next;
        abort_word_reg[open_slot] <= abort_word_next[`PK_WORD_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (map_open) begin
      frame_reg[open_slot] <= map_frame;
    end
  end

  // SEND QUEUE
  // The abort point of the head slot is tracked also while the queue is
  // empty, so the entries are cleared at reset to keep that slot known.
  always @(posedge clk) begin
    if (rst) begin
      queue_reg[0] <= 2'd0;
      queue_reg[1] <= 2'd0;
      queue_reg[2] <= 2'd0;
      queue_reg[3] <= 2'd0;
      q_wr_reg <= 2'd0;
      q_rd_reg <= 2'd0;
      q_count_reg <= 3'd0;
    end else begin
      if (map_open) begin
        queue_reg[q_wr_reg] <= open_slot;
        q_wr_reg <= q_wr_reg + 1'b1;
      end
      if (finish) begin
        q_rd_reg <= q_rd_reg + 1'b1;
      end
      q_count_reg <= q_count_reg + {2'd0, map_open} - {2'd0, finish};
    end
  end

  // SERIALIZER
  // A map that is dead or past its abort point when it comes up is still sent
  // as a header and an aborted trailer, so the framer sees every planned frame.
  always @(posedge clk) begin
    if (rst) begin
      ser_state_reg <= T_IDLE;
      ser_slot_reg <= 2'd0;
      ser_abort_reg <= 1'b0;
      sent_reg <= 11'd0;
      crc_reg <= 32'd0;
      out_valid_reg <= 1'b0;
      out_last_reg <= 1'b0;
      done_valid_reg <= 1'b0;
      done_aborted_reg <= 1'b0;
      done_tag_reg <= {`PK_TAG_W{1'b0}};
      ev_sent_reg <= 1'b0;
      ev_abort_reg <= 1'b0;
    end else begin
      done_valid_reg <= 1'b0;
      ev_sent_reg <= 1'b0;
      ev_abort_reg <= 1'b0;
      if (out_taken) begin
        out_valid_reg <= 1'b0;
      end

      case (ser_state_reg)
        T_IDLE: begin
          if (head_ready && (head_abort || closed_reg[head_slot])) begin
            ser_slot_reg <= head_slot;
            ser_abort_reg <= head_abort;
            sent_reg <= 11'd0;
            ser_state_reg <= T_HDR;
          end
        end

        T_HDR: begin
          if (hdr_load) begin
            out_valid_reg <= 1'b1;
            out_data_reg <= hdr_beat;
            out_last_reg <= 1'b0;
            crc_reg <= crc_next;
            ser_state_reg <= ser_abort_reg ? T_TRL : T_BODY;
          end
        end

        T_BODY: begin
          if (flush) begin
            ser_abort_reg <= 1'b1;
            ser_state_reg <= T_TRL;
          end else if (body_load) begin
            out_valid_reg <= 1'b1;
            out_data_reg <= head_rec;
            crc_reg <= crc_next;
            sent_reg <= sent_reg + 1'b1;
            if (rec_last) begin
              ser_state_reg <= T_TRL;
            end
          end else if (body_empty) begin
            ser_state_reg <= T_TRL;
          end
        end

        T_TRL: begin
          if (trl_load) begin
            out_valid_reg <= 1'b1;
            out_data_reg  <= {`PK_RT_TRAILER, trl_abort, 11'd0, 5'd0, sent_reg, ~crc_reg};
            out_last_reg  <= 1'b1;
            ser_state_reg <= T_LAST;
          end
        end

        T_LAST: begin
          if (finish) begin
            out_last_reg <= 1'b0;
            done_valid_reg <= 1'b1;
            done_tag_reg <= tag_reg[ser_slot_reg];
            done_aborted_reg <= end_dead;
            ev_sent_reg <= !end_dead;
            ev_abort_reg <= end_dead;
            ser_state_reg <= T_IDLE;
          end
        end

        default: ser_state_reg <= T_IDLE;
      endcase
    end
  end

  // READ-AHEAD
  // A flush drops the row in flight with the buffered ones, so the next map
  // never sees a row of this one.
  always @(posedge clk) begin
    if (rst) begin
      rd_row_reg <= 9'd0;
    end else if (rd_issue) begin
      rd_row_reg <= rd_row_reg + 1'b1;
    end else if (ser_state_reg == T_TRL) begin
      rd_row_reg <= 9'd0;
    end
  end

  always @(posedge clk) begin
    if (rst || flush) begin
      row_flight_reg <= 1'b0;
      row_full_reg   <= 2'd0;
    end else begin
      row_flight_reg <= rd_issue;
      if (row_flight_reg) begin
        row_full_reg[row_flight_buf_reg] <= 1'b1;
      end
      if (body_load && ((sent_reg[1:0] == 2'd3) || rec_last)) begin
        row_full_reg[head_buf] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rd_issue) begin
      row_flight_buf_reg <= rd_buf;
    end
    if (row_flight_reg) begin
      row_data_reg[row_flight_buf_reg] <= rec_back;
    end
  end

  // DEADLINE
  // Every frame counts whose map has not been delivered by the deadline,
  // whether it was opened or not.
  wire dl_delivered = (tag_reg[dl_slot] == dl_tag) && (state_reg[dl_slot] == SL_SENT);

  always @(posedge clk) begin
    if (rst) begin
      ev_deadline_reg <= 1'b0;
    end else begin
      ev_deadline_reg <= tb_deadline && !dl_delivered;
    end
  end

  // The abort word is below one frame.
  wire unused_ok = abort_word_next[17];

  // OUTPUTS
  assign m_map_tvalid = out_valid_reg;
  assign m_map_tdata  = out_data_reg;
  assign m_map_tlast  = out_last_reg;

  // A slot whose frame is two or more behind shows as empty, also while its
  // map is still queued, because its tag may then equal that of a frame the
  // burst receiver seeks after a burst of slips.
  genvar g;
  generate
    for (g = 0; g < 4; g = g + 1) begin : g_slot
      assign slot_state[2*g+:2] = behind_reg[g] ? SL_EMPTY : state_reg[g];
      assign slot_tag[3*g+:3] = tag_reg[g];
      assign slot_bursts[10*g+:10] = bursts_reg[g];
    end
  endgenerate

  assign done_valid = done_valid_reg;
  assign done_tag = done_tag_reg;
  assign done_aborted = done_aborted_reg;
  assign map_init_done = init_done_reg;
  assign ev_sent = ev_sent_reg;
  assign ev_abort = ev_abort_reg;
  assign ev_deadline = ev_deadline_reg;

endmodule
