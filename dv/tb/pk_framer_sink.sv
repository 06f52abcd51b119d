`timescale 1ps / 1ps

module pk_framer_sink (
    input  logic        clk,
    input  logic        tvalid,
    output logic        tready,
    input  logic [63:0] tdata,
    input  logic        tlast
);
  import pk_tb_pkg::*;

  // BACKPRESSURE
  int ready_percent = 100;
  int stall_per_million = 0;  // chance per cycle of a long stall
  int stall_min = 100;
  int stall_max = 2000;
  longint hold_until = -1;  // TREADY low up to this edge
  int hold_frame = -1;  // with hold_after_beats, stall inside this map
  int hold_after_beats = 0;
  longint hold_release = 0;  // edge that ends a stall started inside hold_frame
  int unsigned rng;

  // MAP STORE
  localparam int RING = 16;
  localparam int MAX_GRANTS = 1024;
  localparam int MAX_BURSTS = 512;
  int map_frame[RING];
  bit map_aborted[RING];
  longint map_done_cycle[RING];
  int map_done_frame[RING];
  int map_done_fcycle[RING];
  int map_records[RING];
  int map_nburst[RING];
  int map_ngrant[RING];
  int map_neqd[RING];
  int burst_onu[RING][MAX_BURSTS];
  int burst_prof[RING][MAX_BURSTS];
  int burst_start[RING][MAX_BURSTS];
  int burst_len[RING][MAX_BURSTS];
  int burst_first[RING][MAX_BURSTS];
  int burst_count[RING][MAX_BURSTS];
  int grant_onu[RING][MAX_GRANTS];
  int grant_alloc[RING][MAX_GRANTS];
  int grant_start[RING][MAX_GRANTS];
  int grant_len[RING][MAX_GRANTS];
  bit grant_pinned[RING][MAX_GRANTS];
  bit burst_pinned[RING][MAX_BURSTS];
  int map_npinned[RING];
  int eqd_onu[RING][8];
  int eqd_value[RING][8];
  localparam int MAX_WINDOWS = 2;
  int map_nwin[RING];
  bit [3:0] win_kind[RING][MAX_WINDOWS];
  int win_onu[RING][MAX_WINDOWS];
  int win_start[RING][MAX_WINDOWS];
  int win_len[RING][MAX_WINDOWS];

  // COUNTS
  int maps_seen = 0;
  int maps_aborted = 0;
  int maps_empty = 0;
  int last_frame = -1;
  int discarded_through = -1;  // maps up to this frame were discarded by a slip
  longint beats_seen = 0;

  // PARSER STATE
  bit in_map = 1'b0;
  int slot;
  int records;
  bit [31:0] crc;
  int next_word;  // first free word after the previous burst
  int grant_next;  // expected start of the next grant in the current burst
  int grant_sum;
  int ovh;
  bit any_burst;
  int frame;

  initial tready = 1'b1;

  function automatic void seed_rng(int unsigned s);
    rng = s | 1;
  endfunction

  function automatic int unsigned rnd();
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return rng;
  endfunction

  function automatic void clear();
    in_map = 1'b0;
    last_frame = -1;
    hold_until = -1;
    hold_frame = -1;
  endfunction

  function automatic void fail(string msg);
    tb_top.fail($sformatf("map %0d record %0d: %s", frame, records, msg));
  endfunction

  // Closes the burst in progress and checks its length against its grants.
  function automatic void close_burst(bit complete);
    int b;
    if (!any_burst) return;
    b = map_nburst[slot] - 1;
    if (burst_count[slot][b] == 0 && complete) fail($sformatf("burst %0d has no grant", b));
    if (complete && burst_len[slot][b] != ovh + grant_sum)
      fail($sformatf("burst of ONU %0d at word %0d has length %0d, overhead %0d plus grants %0d",
                     burst_onu[slot][b], burst_start[slot][b], burst_len[slot][b], ovh, grant_sum));
  endfunction

  function automatic void header(bit [63:0] beat);
    frame = beat[31:0];
    records = 0;
    if (beat[59:32] != 0) fail($sformatf("header reserved bits 0x%016h", beat));
    if (last_frame >= 0 && frame != last_frame + 1)
      fail($sformatf("header frame %0d follows map of frame %0d", frame, last_frame));
    slot = frame % RING;
    map_frame[slot] = frame;
    map_aborted[slot] = 1'b0;
    map_nburst[slot] = 0;
    map_ngrant[slot] = 0;
    map_neqd[slot] = 0;
    map_npinned[slot] = 0;
    map_nwin[slot] = 0;
    crc = crc32_beat(32'hFFFF_FFFF, beat);
    next_word = 0;
    any_burst = 1'b0;
    in_map = 1'b1;
  endfunction

  function automatic void record(bit [63:0] beat);
    int e = tb_top.epoch_of_map(frame);
    records++;
    crc = crc32_beat(crc, beat);
    case (beat[63:60])
      RT_EQD: begin
        if (any_burst) fail("EqD update after a burst");
        if (beat[51:22] != 0) fail($sformatf("EqD update reserved bits 0x%016h", beat));
        if (map_neqd[slot] == 8) fail("more than 8 EqD updates");
        else begin
          eqd_onu[slot][map_neqd[slot]] = beat[59:52];
          eqd_value[slot][map_neqd[slot]] = beat[21:0];
          map_neqd[slot]++;
        end
      end
      RT_BURST: begin
        int b = map_nburst[slot];
        int start = beat[33:17];
        int len = beat[16:0];
        close_burst(1'b1);
        if (beat[49:34] != 0) fail($sformatf("burst reserved bits 0x%016h", beat));
        if (b == MAX_BURSTS) begin
          fail("too many bursts");
          return;
        end
        if (start < next_word)
          fail($sformatf("burst at word %0d overlaps the previous one ending at %0d", start, next_word));
        if (start + len > FRAME_WORDS)
          fail($sformatf("burst at word %0d of length %0d ends past the frame", start, len));
        ovh = prof_overhead(tb_top.ep_prof[e][beat[51:50]]);
        burst_onu[slot][b] = beat[59:52];
        burst_prof[slot][b] = beat[51:50];
        burst_start[slot][b] = start;
        burst_len[slot][b] = len;
        burst_first[slot][b] = map_ngrant[slot];
        burst_count[slot][b] = 0;
        burst_pinned[slot][b] = 1'b0;
        map_nburst[slot]++;
        next_word = start + len;
        grant_next = start + ovh;
        grant_sum = 0;
        any_burst = 1'b1;
      end
      RT_GRANT, RT_PINNED: begin
        int g = map_ngrant[slot];
        int b = map_nburst[slot] - 1;
        bit pinned = beat[63:60] == RT_PINNED;
        if (!any_burst) begin
          fail("grant before any burst");
          return;
        end
        // a pinned burst holds its pinned grant alone
        if (burst_count[slot][b] != 0 && (pinned || burst_pinned[slot][b]))
          fail($sformatf("pinned and other grants of allocation %0d share the burst at word %0d", beat[49:40],
                         burst_start[slot][b]));
        if (beat[51:50] != 0 || beat[39:34] != 0) fail($sformatf("grant reserved bits 0x%016h", beat));
        if (beat[59:52] != burst_onu[slot][b])
          fail($sformatf("grant of ONU %0d inside the burst of ONU %0d", beat[59:52], burst_onu[slot][b]));
        if (beat[33:17] != grant_next)
          fail($sformatf("grant of allocation %0d starts at word %0d, expected %0d", beat[49:40],
                         beat[33:17], grant_next));
        if (beat[16:0] == 0) fail($sformatf("grant of allocation %0d has length 0", beat[49:40]));
        if (g == MAX_GRANTS) begin
          fail("too many grants");
          return;
        end
        grant_onu[slot][g] = beat[59:52];
        grant_alloc[slot][g] = beat[49:40];
        grant_start[slot][g] = beat[33:17];
        grant_len[slot][g] = beat[16:0];
        grant_pinned[slot][g] = pinned;
        if (pinned) begin
          burst_pinned[slot][b] = 1'b1;
          map_npinned[slot]++;
        end
        map_ngrant[slot]++;
        burst_count[slot][b]++;
        grant_next = beat[33:17] + beat[16:0];
        grant_sum += beat[16:0];
      end
      RT_RANGING, RT_DISCOVERY: begin
        int w = map_nwin[slot];
        int start = beat[33:17];
        int len = beat[16:0];
        int want_len = prof_overhead(tb_top.ep_prof[e][0]) + 8;
        close_burst(1'b1);
        any_burst = 1'b0;
        if (beat[51:34] != 0 || (beat[63:60] == RT_DISCOVERY && beat[59:52] != 0))
          fail($sformatf("window record reserved bits 0x%016h", beat));
        if (start < next_word)
          fail($sformatf("window grant at word %0d overlaps the burst ending at %0d", start, next_word));
        if (len != want_len) fail($sformatf("window grant of %0d words, expected %0d", len, want_len));
        if (w == MAX_WINDOWS) begin
          fail("more than one window record");
          return;
        end
        win_kind[slot][w] = beat[63:60];
        win_onu[slot][w] = beat[59:52];
        win_start[slot][w] = start;
        win_len[slot][w] = len;
        map_nwin[slot]++;
        next_word = start + len;
      end
      default: fail($sformatf("unexpected record type %0d (0x%016h)", beat[63:60], beat));
    endcase
  endfunction

  function automatic void trailer(bit [63:0] beat);
    bit abort = beat[59];
    int e = tb_top.epoch_of_map(frame);
    longint abort_cycle = tb_top.word_cycle(tb_top.word_index(frame, -tb_top.ep_abort_lead[e]));
    if (beat[58:48] != 0) fail($sformatf("trailer reserved bits 0x%016h", beat));
    if (beat[47:32] != records) fail($sformatf("trailer count %0d, beats sent %0d", beat[47:32], records));
    if (beat[31:0] != ~crc) fail($sformatf("trailer CRC 0x%08h, expected 0x%08h", beat[31:0], ~crc));
    if (!abort) begin
      close_burst(1'b1);
      if (map_ngrant[slot] > 512) fail($sformatf("%0d grant records", map_ngrant[slot]));
      if (tb_top.tb_running && tb_top.cycle > abort_cycle)
        fail($sformatf("map delivered %0d cycles past its abort point without the abort mark",
                       tb_top.cycle - abort_cycle));
    end else begin
      maps_aborted++;
      if (tb_top.tb_running && tb_top.cycle < abort_cycle && frame > discarded_through)
        fail($sformatf("map aborted %0d cycles before its abort point", abort_cycle - tb_top.cycle));
    end
    map_aborted[slot] = abort;
    map_records[slot] = records;
    map_done_cycle[slot] = tb_top.cycle;
    map_done_frame[slot] = tb_top.tb_frame;
    map_done_fcycle[slot] = tb_top.tb_fcycle;
    if (records == 0) maps_empty++;
    maps_seen++;
    last_frame = frame;
    in_map = 1'b0;
    // Maps planned on the free-running time base are checked for format only.
    if (tb_top.tb_running) tb_top.map_done(slot);
  endfunction

  // A beat in a reset cycle is no transfer. The valid flop holds its start
  // value until the first edge of rst clears it.
  always @(posedge clk) begin
    if (tvalid && tready && !tb_top.rst) begin
      beats_seen++;
      if (!in_map) begin
        if (tdata[63:60] != RT_HEADER)
          tb_top.fail($sformatf("map beat 0x%016h outside a map, expected a header", tdata));
        else header(tdata);
        if (tlast) fail("TLAST on a header");
      end else if (tdata[63:60] == RT_TRAILER) begin
        if (!tlast) fail("trailer without TLAST");
        trailer(tdata);
      end else begin
        if (tlast) fail("TLAST on a record");
        record(tdata);
        if (hold_frame == frame && records == hold_after_beats) begin
          hold_until = hold_release;
          hold_frame = -1;
        end
      end
    end

    // next TREADY
    if (tb_top.cycle < hold_until) tready <= 1'b0;
    else if (stall_per_million > 0 && (rnd() % 1000000) < stall_per_million) begin
      hold_until = tb_top.cycle + stall_min + (rnd() % (stall_max - stall_min + 1));
      tready <= 1'b0;
    end else tready <= (ready_percent >= 100) || ((rnd() % 100) < ready_percent);
  end

endmodule
