// Expected bursts of the monitor, matched against measurements and energy.
`include "pk_defs.vh"

module pk_mon_list #(
    parameter DEPTH  = 64,
    parameter ENERGY = 1
) (
    input  wire                 clk,
    input  wire                 rst,
    input  wire                 flush,
    input  wire                 load_valid,
    input  wire [         19:0] load_reset,
    input  wire [         19:0] load_open,
    input  wire [         19:0] load_close,
    input  wire [         19:0] load_extent,
    input  wire [         19:0] load_delim,
    input  wire [`PK_ONU_W-1:0] load_onu,
    input  wire [`PK_TAG_W-1:0] load_tag,
    input  wire [          1:0] load_slot,
    input  wire [          9:0] load_first,
    input  wire [          4:0] load_count,
    input  wire [          1:0] load_kind,
    output wire                 load_full,
    input  wire                 probe_meas,
    input  wire [         19:0] probe_meas_time,
    input  wire [         19:0] probe_lane0_ahead,
    input  wire [         19:0] probe_lane1_ahead,
    input  wire [         19:0] probe_lane0_back,
    input  wire [         19:0] now_time,
    input  wire [         19:0] decide_time,        // now_time less the decision lag
    output wire                 match_valid,
    output wire                 match_window,
    output wire [         19:0] match_delim,        // a cycle after match_valid
    output wire [`PK_ONU_W-1:0] match_onu,
    output wire [`PK_TAG_W-1:0] match_tag,
    output wire [          1:0] match_slot,
    output wire [          9:0] match_first,
    output wire [          4:0] match_count,
    output wire                 unmatched,
    output wire                 miss_valid,
    output wire [`PK_ONU_W-1:0] miss_onu,
    output wire                 inside_lane0,
    output wire                 inside_lane1
);

  localparam integer PW = $clog2(DEPTH);
  localparam integer CW = $clog2(DEPTH + 1);
  localparam [CW-1:0] FULL = DEPTH;
  localparam integer PAYLOAD_W = 20 + `PK_ONU_W + `PK_TAG_W + 2 + 10 + 5;

  // Times are a frame tag over a word. Tags compare modulo 8, a later tag
  // being one to three frames ahead.
  function time_le;
    input [19:0] a;
    input [19:0] b;
    reg [2:0] ahead;
    begin
      ahead   = b[19:17] - a[19:17];
      time_le = (ahead == 3'd0) ? (a[16:0] <= b[16:0]) : ~ahead[2];
    end
  endfunction

  // ENTRIES
  reg     [DEPTH-1:0] valid_reg;
  reg     [DEPTH-1:0] taken_reg;
  reg     [DEPTH-1:0] decided_reg;
  reg     [     19:0] reset_reg                                              [0:DEPTH-1];
  reg     [     19:0] open_reg                                               [0:DEPTH-1];
  reg     [     19:0] close_reg                                              [0:DEPTH-1];
  reg     [     19:0] extent_reg                                             [0:DEPTH-1];
  reg     [      7:0] onu_reg                                                [0:DEPTH-1];
  reg     [      1:0] kind_reg                                               [0:DEPTH-1];

  reg     [   PW-1:0] head_reg;  // oldest entry, next to retire
  reg     [   PW-1:0] next_reg;  // oldest entry not yet decided
  reg     [   PW-1:0] tail_reg;
  reg     [   CW-1:0] used_reg;
  reg     [   CW-1:0] open_count_reg;  // entries not yet decided

  wire                push = load_valid & (used_reg != FULL) & ~flush;

  // PROBE
  reg     [DEPTH-1:0] hit_reg;
  reg     [DEPTH-1:0] lane0_reg;
  reg     [DEPTH-1:0] lane1_reg;
  reg                 last_lane0_reg;
  reg                 last_lane1_reg;
  reg                 meas_reg;
  reg     [DEPTH-1:0] fresh_reg;  // loaded after the probe compared the slot

  integer             i;
  always @(posedge clk) begin
    for (i = 0; i < DEPTH; i = i + 1) begin
      hit_reg[i] <= time_le(open_reg[i], probe_meas_time) & time_le(probe_meas_time, close_reg[i]);
    end
  end

  always @(posedge clk) begin
    if (rst) meas_reg <= 1'b0;
    else meas_reg <= probe_meas;
  end

  always @(posedge clk) begin
    for (i = 0; i < DEPTH; i = i + 1) begin
      fresh_reg[i] <= push & (tail_reg == i[PW-1:0]);
    end
  end

  wire [DEPTH-1:0] live = valid_reg & ~fresh_reg;

  // RETIRED EXTENT
  // Energy may trail an extent by the drift margin after its entry retired,
  // so the extent end of the last retired entry is kept. It is dropped two
  // frames on, well past the largest margin, before its tag could wrap.
  reg              last_valid_reg;
  reg  [     19:0] last_extent_reg;

  wire             retire;
  wire [      2:0] last_age = now_time[19:17] - last_extent_reg[19:17];

  always @(posedge clk) begin
    if (rst || flush) last_valid_reg <= 1'b0;
    else if (retire) last_valid_reg <= 1'b1;
    else if (last_age == 3'd2) last_valid_reg <= 1'b0;
  end

  always @(posedge clk) begin
    if (retire) last_extent_reg <= extent_reg[head_reg];
  end

  // Lane 1 holds the word after lane 0, so its compares are those of lane 0
  // moved by one word: the reset may also equal the lane-1 time plus the
  // margin, and the extent end must not equal the lane-0 time less it.
  generate
    if (ENERGY != 0) begin : g_energy
      always @(posedge clk) begin
        for (i = 0; i < DEPTH; i = i + 1) begin
          lane0_reg[i] <= time_le(
              reset_reg[i], probe_lane0_ahead
          ) & time_le(
              probe_lane0_back, extent_reg[i]
          );
          lane1_reg[i] <= (time_le(
              reset_reg[i], probe_lane0_ahead
          ) | (reset_reg[i] == probe_lane1_ahead)) & time_le(
              probe_lane0_back, extent_reg[i]
          ) & (extent_reg[i] != probe_lane0_back);
        end
      end

      // The entry retiring in this cycle leaves the live mask before its
      // extent is kept, so it is compared here as well.
      always @(posedge clk) begin
        last_lane0_reg <= (last_valid_reg & time_le(
            probe_lane0_back, last_extent_reg
        )) | (retire & time_le(
            probe_lane0_back, extent_reg[head_reg]
        ));
        last_lane1_reg <= (last_valid_reg & time_le(
            probe_lane0_back, last_extent_reg
        ) & (last_extent_reg != probe_lane0_back)) | (retire & time_le(
            probe_lane0_back, extent_reg[head_reg]
        ) & (extent_reg[head_reg] != probe_lane0_back));
      end
    end else begin : g_no_energy
      always @(posedge clk) begin
        lane0_reg      <= {DEPTH{1'b0}};
        lane1_reg      <= {DEPTH{1'b0}};
        last_lane0_reg <= 1'b0;
        last_lane1_reg <= 1'b0;
      end
      wire unused_ok = ^{probe_lane0_ahead, probe_lane1_ahead, probe_lane0_back,
                         reset_reg[0], last_valid_reg, last_extent_reg};
    end
  endgenerate

  assign inside_lane0 = (|(lane0_reg & live)) | last_lane0_reg;
  assign inside_lane1 = (|(lane1_reg & live)) | last_lane1_reg;

  // MATCH
  // The earliest eligible entry wins, counting from the head. A burst takes
  // one delimiter and a window any number.
  reg [DEPTH-1:0] window_mask;
  reg [DEPTH-1:0] from_head_mask;

  always @(*) begin
    for (i = 0; i < DEPTH; i = i + 1) begin
      window_mask[i]    = kind_reg[i][1];
      from_head_mask[i] = (i >= head_reg);
    end
  end

  wire [DEPTH-1:0] eligible = hit_reg & live & ~decided_reg & (window_mask | ~taken_reg);
  wire [DEPTH-1:0] eligible_late = eligible & from_head_mask;

  reg  [   PW-1:0] first_any;
  reg  [   PW-1:0] first_late;

  always @(*) begin
    first_any  = {PW{1'b0}};
    first_late = {PW{1'b0}};
    for (i = DEPTH - 1; i >= 0; i = i - 1) begin
      if (eligible[i]) first_any = i[PW-1:0];
      if (eligible_late[i]) first_late = i[PW-1:0];
    end
  end

  wire [PW-1:0] pick = (|eligible_late) ? first_late : first_any;
  wire matched = meas_reg & (|eligible);

  assign match_valid  = matched;
  assign match_window = kind_reg[pick][1];
  assign unmatched    = meas_reg & ~(|eligible);

  // PAYLOAD
  // The fields that only leave with a match sit in a register file, read at
  // the pick and out a cycle later. A picked entry was written two or more
  // cycles before, so the read never meets the write of its own word.
  wire [63:0] payload_wr_data = {
    {(64 - PAYLOAD_W) {1'b0}}, load_delim, load_onu, load_tag, load_slot, load_first, load_count
  };
  wire [63:0] payload_rd_data;
  wire [PAYLOAD_W-1:0] payload = payload_rd_data[PAYLOAD_W-1:0];
  wire [5:0] payload_wr_addr = {{(6 - PW) {1'b0}}, tail_reg};
  wire [5:0] payload_rd_addr = {{(6 - PW) {1'b0}}, pick};

  // One 64x64 register file, so DEPTH is at most 64.
  pk_ram_tile_1r1w #(
      .KIND(1),
      .TAW (6),
      .TW  (64)
  ) u_payload (
      .clk  (clk),
      .wen  (push),
      .waddr(payload_wr_addr),
      .wdata(payload_wr_data),
      .ren  (~rst),
      .raddr(payload_rd_addr),
      .rdata(payload_rd_data)
  );

  assign {match_delim, match_onu, match_tag, match_slot, match_first, match_count} = payload;

  // DECIDE
  // The oldest undecided entry is decided once the time passes its decision
  // point, and a burst that took no delimiter by then is missing. The point
  // is its close plus the decision lag, so the close is compared with the
  // time less that lag and no decision time is stored.
  wire decide = (open_count_reg != {CW{1'b0}}) & ~time_le(decide_time, close_reg[next_reg]);
  wire next_taken = taken_reg[next_reg] | (matched & (pick == next_reg));

  assign miss_valid = decide & ~kind_reg[next_reg][1] & ~next_taken;
  assign miss_onu = onu_reg[next_reg];

  // RETIRE
  assign retire = (used_reg != open_count_reg) & ~time_le(now_time, extent_reg[head_reg]);

  always @(posedge clk) begin
    if (rst || flush) begin
      valid_reg      <= {DEPTH{1'b0}};
      taken_reg      <= {DEPTH{1'b0}};
      decided_reg    <= {DEPTH{1'b0}};
      head_reg       <= {PW{1'b0}};
      next_reg       <= {PW{1'b0}};
      tail_reg       <= {PW{1'b0}};
      used_reg       <= {CW{1'b0}};
      open_count_reg <= {CW{1'b0}};
    end else begin
      if (matched && !match_window) taken_reg[pick] <= 1'b1;
      if (decide) begin
        decided_reg[next_reg] <= 1'b1;
        next_reg <= next_reg + 1'b1;
      end
      if (retire) begin
        valid_reg[head_reg] <= 1'b0;
        head_reg <= head_reg + 1'b1;
      end
      if (push) begin
        valid_reg[tail_reg]   <= 1'b1;
        taken_reg[tail_reg]   <= 1'b0;
        decided_reg[tail_reg] <= 1'b0;
        tail_reg              <= tail_reg + 1'b1;
      end
      used_reg <= used_reg + {{(CW - 1) {1'b0}}, push} - {{(CW - 1) {1'b0}}, retire};
      open_count_reg <= open_count_reg + {{(CW - 1) {1'b0}}, push} - {{(CW - 1) {1'b0}}, decide};
    end
  end

  always @(posedge clk) begin
    if (push) begin
      reset_reg[tail_reg]  <= load_reset;
      open_reg[tail_reg]   <= load_open;
      close_reg[tail_reg]  <= load_close;
      extent_reg[tail_reg] <= load_extent;
      onu_reg[tail_reg]    <= load_onu;
      kind_reg[tail_reg]   <= load_kind;
    end
  end

  assign load_full = load_valid & (used_reg == FULL) & ~flush;

  wire unused_ok = ^payload_rd_data[63:PAYLOAD_W];

endmodule
