module pk_sb #(
    parameter int ABORT_SLACK = 4,   // cycles either side of the abort point
    parameter int MAX_MESSAGES = 40
) (
    input wire        clk,
    input wire        rst,
    input wire        frame_strobe,
    input wire        frame_strobe_lane,
    input wire        s_rpt_tvalid,
    input wire        s_rpt_tready,
    input wire [63:0] s_rpt_tdata,
    input wire        s_ntc_tvalid,
    input wire        s_ntc_tready,
    input wire [63:0] s_ntc_tdata,
    input wire        m_map_tvalid,
    input wire        m_map_tready,
    input wire [63:0] m_map_tdata,
    input wire        m_map_tlast,
    input wire        brx_reset,
    input wire        brx_reset_lane,
    input wire [ 1:0] brx_profile,
    input wire        brx_lock_open,
    input wire        brx_lock_open_lane,
    input wire        brx_lock_close,
    input wire        brx_lock_close_lane,
    input wire        phy_meas_valid,
    input wire [16:0] phy_meas_word,
    input wire [ 4:0] phy_meas_bit,
    input wire [ 1:0] phy_energy,
    input wire        s_axil_aclk,
    input wire [11:0] s_axil_awaddr,
    input wire        s_axil_awvalid,
    input wire        s_axil_awready,
    input wire [31:0] s_axil_wdata,
    input wire        s_axil_wvalid,
    input wire        s_axil_wready,
    input wire [ 1:0] s_axil_bresp,
    input wire        s_axil_bvalid,
    input wire        s_axil_bready
);
  import pk_ref_pkg::*;

  pk_ref_model model = new();

  // RESULTS
  int errors;
  int messages;
  int maps_delivered;
  int maps_aborted;
  int records_checked;
  int strobes_checked;
  int strobes_expected;  // strobes of delivered maps
  int strobes_late[3];   // strobes that a first alignment passed, by kind

  // TIME BASE
  longint      cycle;
  bit          aligned;
  bit          free_run = 1'b0;   // the model plans the free run after rst, set before rst falls
  bit          modelled;          // the model follows the time base
  int unsigned frame;
  longint      frame_cycle0;
  int          phase;
  longint      next_cycle0;
  bit          strobe_held;       // strobe of the last cycle, acted on in this one
  bit          strobe_held_lane;
  bit          strobe_realigns;   // the strobe of this cycle is not in place
  longint      realign_cycle;
  longint      readout_end;       // first cycle after the notice readout
  longint      cutoff_cycle0;     // frame_cycle0 of the frame whose cutoff was taken
  int unsigned cutoff_block;      // CUTOFF at the block, which sees a swap one cycle later
  bit          trailer_at_slip;   // a trailer was on the map port when the slip came

  // MAP STREAM
  ref_map      discarded[$];
  ref_map      current;
  int          beat_index;
  bit          header_shown;   // TVALID seen on the first beat of the map in progress
  int unsigned header_frame;   // frame of that first TVALID
  bit [63:0]   sent[$];

  // Four queues under a two-bit index. An index that can miss the array makes the
  // generated code build a spare queue in every cycle. Kind 3 does not occur.
  ref_strobe_t expected[4][$];

  function automatic void fail(string text);
    errors++;
    if (messages < MAX_MESSAGES) $display("pk_sb: cycle %0d: %s", cycle, text);
    else if (messages == MAX_MESSAGES) $display("pk_sb: further messages suppressed");
    messages++;
  endfunction

  // FIELD COMPARISON
  function automatic void compare_field(int unsigned map_frame, int index, string name,
                                        longint unsigned want, longint unsigned seen);
    if (want != seen)
      fail($sformatf("map %0d record %0d %s: expected 0x%0h, seen 0x%0h", map_frame, index, name,
                     want, seen));
  endfunction

  function automatic void compare_beat(int unsigned map_frame, int index, bit [63:0] want,
                                       bit [63:0] seen);
    bit [63:0] used;
    records_checked++;
    if (want == seen) return;
    compare_field(map_frame, index, "type", want[63:60], seen[63:60]);
    if (want[63:60] != seen[63:60]) return;
    case (want[63:60])
      4'h1: begin
        compare_field(map_frame, index, "frame", want[31:0], seen[31:0]);
        used = 64'hF000_0000_FFFF_FFFF;
      end
      4'h7: begin
        compare_field(map_frame, index, "onu", want[59:52], seen[59:52]);
        compare_field(map_frame, index, "eqd", want[21:0], seen[21:0]);
        used = 64'hFFF0_0000_003F_FFFF;
      end
      4'h3: begin
        compare_field(map_frame, index, "onu", want[59:52], seen[59:52]);
        compare_field(map_frame, index, "profile", want[51:50], seen[51:50]);
        compare_field(map_frame, index, "start", want[33:17], seen[33:17]);
        compare_field(map_frame, index, "length", want[16:0], seen[16:0]);
        used = 64'hFFFC_0003_FFFF_FFFF;
      end
      4'h2, 4'h4: begin
        compare_field(map_frame, index, "onu", want[59:52], seen[59:52]);
        compare_field(map_frame, index, "allocation", want[49:40], seen[49:40]);
        compare_field(map_frame, index, "start", want[33:17], seen[33:17]);
        compare_field(map_frame, index, "length", want[16:0], seen[16:0]);
        used = 64'hFFF3_FF03_FFFF_FFFF;
      end
      4'h5, 4'h6: begin
        compare_field(map_frame, index, "onu", want[59:52], seen[59:52]);
        compare_field(map_frame, index, "start", want[33:17], seen[33:17]);
        compare_field(map_frame, index, "length", want[16:0], seen[16:0]);
        used = 64'hFFF0_0003_FFFF_FFFF;
      end
      4'hF: begin
        compare_field(map_frame, index, "abort", want[59], seen[59]);
        compare_field(map_frame, index, "count", want[47:32], seen[47:32]);
        compare_field(map_frame, index, "crc", want[31:0], seen[31:0]);
        used = 64'hF800_FFFF_FFFF_FFFF;
      end
      default: used = 64'hF000_0000_0000_0000;
    endcase
    compare_field(map_frame, index, "reserved bits", '0, seen & ~used);
  endfunction

  // STROBES
  function automatic void expect_strobes(ref_map m);
    foreach (m.strobes[i]) begin
      ref_strobe_t s = m.strobes[i];
      bit [1:0] k = 2'(s.kind);
      int at = expected[k].size();
      while (at > 0 && expected[k][at-1].cycle > s.cycle) at--;
      expected[k].insert(at, s);
      strobes_expected++;
    end
  endfunction

  // A first alignment of a planned free run keeps the frames planned in it, and their strobes
  // follow the new count. A strobe whose word now lies in the strobe cycle or before it has
  // passed, so it is late and never fires.
  function automatic void retime_strobes(longint strobe_cycle);
    model.ref_retime();
    for (int k = 0; k < 3; k++) begin
      ref_strobe_t queued[$] = expected[2'(k)];
      expected[2'(k)].delete();
      foreach (queued[i]) begin
        ref_strobe_t s = queued[i];
        model.ref_word_cycle(s.frame, s.word, s.cycle, s.lane);
        if (s.cycle > strobe_cycle) expected[2'(k)].push_back(s);
        else strobes_late[k]++;
      end
    end
  endfunction

  function automatic string strobe_name(bit [1:0] k);
    return (k == 0) ? "brx_reset" : (k == 1) ? "brx_lock_open" : "brx_lock_close";
  endfunction

  function automatic void check_strobe(bit [1:0] k, bit fired, bit lane, bit [1:0] profile);
    while (expected[k].size() != 0 && expected[k][0].cycle < cycle) begin
      ref_strobe_t s = expected[k].pop_front();
      fail($sformatf("%s of frame %0d word %0d missing at cycle %0d", strobe_name(k), s.frame,
                     s.word, s.cycle));
    end
    if (!fired) return;
    if (expected[k].size() == 0 || expected[k][0].cycle != cycle) begin
      fail($sformatf("%s fired unexpectedly (lane %0d)", strobe_name(k), lane));
      return;
    end
    begin
      ref_strobe_t s = expected[k].pop_front();
      strobes_checked++;
      if (s.lane != lane)
        fail($sformatf("%s of frame %0d word %0d in lane %0d, expected lane %0d", strobe_name(k),
                       s.frame, s.word, lane, s.lane));
      if (k == 0 && s.profile != profile)
        fail($sformatf("brx_profile %0d for frame %0d word %0d, expected %0d", profile, s.frame,
                       s.word, s.profile));
    end
  endfunction

  // TIME BASE TRACKING
  function automatic longint frame_length(int p);
    return (p == 0) ? 66666 : 66667;
  endfunction

  function automatic void flywheel_start();
    phase = (phase + 1) % 3;
    frame++;
    frame_cycle0 = cycle;
    next_cycle0 = cycle + frame_length(phase);
    if (modelled) model.ref_frame_start(frame, cycle, phase);
  endfunction

  function automatic bit in_place(longint strobe_cycle, bit lane);
    return aligned && frame_cycle0 == strobe_cycle && lane == (phase == 1);
  endfunction

  // Acts on the strobe of the last cycle. The new time counts from word 0 in the strobe cycle,
  // and the frame number steps unless the flywheel started a frame in that cycle. Returns 1
  // when the frame number steps.
  function automatic bit strobe_event(bit lane);
    longint strobe_cycle = cycle - 1;
    bit step = frame_cycle0 != strobe_cycle;
    bit was_aligned = aligned;
    bit was_modelled = modelled;
    if (in_place(strobe_cycle, lane)) return 0;

    // slip
    if (aligned) begin
      foreach (model.maps[i]) discarded.push_back(model.maps[i]);
      model.ref_slip();
      expected[0].delete();
      expected[1].delete();
      expected[2].delete();
      trailer_at_slip = beat_index != 0 && m_map_tvalid && m_map_tdata[63:60] == 4'hF &&
          !m_map_tdata[59];
    end

    // realign
    phase = lane ? 1 : 0;
    if (step) frame++;
    frame_cycle0 = strobe_cycle;
    next_cycle0 = strobe_cycle + frame_length(phase);
    aligned = 1;
    modelled = 1;
    realign_cycle = cycle;
    if (step || !was_modelled) begin
      model.ref_frame_start(frame, strobe_cycle, phase);
    end else begin
      // The flywheel already started this frame in the strobe cycle and may have run its
      // cutoff there, so the model keeps the frame and takes the new phase only.
      model.cur_phase = phase;
      model.aligned = 1;
    end
    if (was_modelled && !was_aligned) retime_strobes(strobe_cycle);
    return step;
  endfunction

  // MAP TRACKING
  function automatic void map_beat(bit [63:0] data, bit last);
    bit slip_trailer = trailer_at_slip;
    trailer_at_slip = 0;
    if (beat_index == 0) begin
      // A map aborted before its header went out is a lone trailer.
      if (data[63:60] == 4'h1) begin
        model.ref_map_header(data[31:0]);
        while (discarded.size() != 0 && discarded[0].frame != data[31:0])
          void'(discarded.pop_front());
      end
      if (discarded.size() != 0) current = discarded.pop_front();
      else if (model.maps.size() != 0) current = model.maps[0];
      else begin
        fail($sformatf("map beat 0x%016h with no map planned", data));
        return;
      end
      sent.delete();
    end
    if (data[63:60] == 4'hF && data[59]) begin
      int records = (sent.size() == 0) ? 0 : sent.size() - 1;
      bit [63:0] trailer = {4'hF, 1'b1, 11'd0, 16'(records), ref_crc32(sent)};
      compare_beat(current.frame, beat_index, trailer, data);
      if (!last) fail($sformatf("abort trailer of map %0d without TLAST", current.frame));
      if (model.maps.size() != 0 && model.maps[0] == current) begin
        // A map whose header shows from frame T - 1 on may have been opened
        // there, and such a map is sent dead at once.
        if (cycle + ABORT_SLACK < current.abort_cycle &&
            longint'(header_frame) + 1 < longint'(current.frame))
          fail($sformatf("map %0d aborted %0d cycles before its abort point", current.frame,
                         current.abort_cycle - cycle));
        model.ref_map_aborted(current.frame);
      end
      maps_aborted++;
      beat_index = 0;
      return;
    end
    if (beat_index < current.beats.size())
      compare_beat(current.frame, beat_index, current.beats[beat_index], data);
    else fail($sformatf("map %0d longer than expected", current.frame));
    if (data[63:60] == 4'hF) begin
      compare_field(current.frame, beat_index, "count of the beats sent", sent.size() - 1,
                    data[47:32]);
      compare_field(current.frame, beat_index, "crc of the beats sent", ref_crc32(sent),
                    data[31:0]);
    end
    sent.push_back(data);
    if (last != (data[63:60] == 4'hF))
      fail($sformatf("map %0d record %0d TLAST %0d", current.frame, beat_index, last));
    beat_index++;
    if (!last) return;
    beat_index = 0;
    if (model.maps.size() != 0 && model.maps[0] == current) begin
      if (cycle > current.abort_cycle + ABORT_SLACK)
        fail($sformatf("map %0d delivered %0d cycles after its abort point", current.frame,
                       cycle - current.abort_cycle));
      model.ref_map_delivered(current.frame);
      expect_strobes(current);
      maps_delivered++;
    end else if (slip_trailer) begin
      // presented before the slip, so the frame is not sent
      maps_aborted++;
    end else begin
      fail($sformatf("map %0d of a discarded frame sent whole", current.frame));
    end
  endfunction

  // NOTICE PORT
  bit ntc_open;  // s_ntc_tready seen high since reset
  int notices_seen;
  int ntc_ready_errors;

  // READY is low in the 32 readout cycles from a cutoff, which are frame cycles CUTOFF to
  // CUTOFF + 31, or the 32 from the end of the swap hold when that is later, except when a
  // realign comes in between. There either value is taken. A
  // realigning strobe may hold READY low in its own cycle and in the cycle it takes effect.
  function automatic void notice_cycle();
    longint fcycle = cycle - frame_cycle0;
    int unsigned cutoff = model.ref_cutoff_cycle();
    bit low_by_frame = fcycle >= cutoff && fcycle < cutoff + 32;
    bit low_by_cutoff = cycle < readout_end;
    bit realigning = strobe_realigns || cycle == realign_cycle;
    bit may_low = model.notice_en && (low_by_frame || low_by_cutoff || realigning);
    bit may_high = !(model.notice_en && low_by_frame && low_by_cutoff);
    if (s_ntc_tvalid && s_ntc_tready) begin
      notices_seen++;
      void'(model.ref_notice(s_ntc_tdata, frame, int'(fcycle)));
    end
    if (s_ntc_tready) ntc_open = 1;
    if (!ntc_open) return;
    if (s_ntc_tready ? !may_high : !may_low) begin
      ntc_ready_errors++;
      if (ntc_ready_errors <= 4)
        fail($sformatf("s_ntc_tready %0d in frame cycle %0d", s_ntc_tready, fcycle));
    end
  endfunction

  // MAIN
  always @(posedge clk) begin
    if (rst) begin
      ntc_open = 0;
      model.ref_reset();
      aligned = 0;
      modelled = 0;

      // free run from frame 0, word 0 in the first cycle after rst
      frame = 0;
      phase = 0;
      frame_cycle0 = cycle + 1;
      next_cycle0 = cycle + 1 + frame_length(0);
      strobe_held = 0;
      strobe_realigns = 0;
      realign_cycle = -1;
      readout_end = 0;
      cutoff_cycle0 = -1;
      cutoff_block = model.ref_cutoff();
      trailer_at_slip = 0;
      beat_index = 0;
      header_shown = 0;
      discarded.delete();
      sent.delete();
      expected[0].delete();
      expected[1].delete();
      expected[2].delete();
    end else begin
      // time of this cycle
      if (free_run && !modelled && cycle == frame_cycle0) begin
        model.ref_frame_start(frame, cycle, phase);
        modelled = 1;
      end
      if (strobe_held) void'(strobe_event(strobe_held_lane));
      if (cycle == next_cycle0) flywheel_start();
      strobe_held = frame_strobe;
      strobe_held_lane = frame_strobe_lane;
      strobe_realigns = frame_strobe && !in_place(cycle, frame_strobe_lane);

      // cutoff, in the first cycle of a frame at or past CUTOFF and not before the end of the
      // swap hold, also in a frame that a realign entered during the hold
      if (cutoff_cycle0 != frame_cycle0 && cycle - frame_cycle0 >= longint'(cutoff_block) &&
          cycle >= model.hold_end) begin
        cutoff_cycle0 = frame_cycle0;
        readout_end   = cycle + 32;
        if (modelled) model.ref_cutoff_at(frame, cycle);
      end
      cutoff_block = model.ref_cutoff();

      // ports
      if (modelled) begin
        model.ref_tick(cycle);
        if (phy_meas_valid) model.ref_measure(phy_meas_word, phy_meas_bit, cycle);
        if (phy_energy != 0) model.ref_energy(phy_energy, cycle);
      end
      if (s_rpt_tvalid && s_rpt_tready) begin
        if (modelled) void'(model.ref_report(s_rpt_tdata, frame, int'(cycle - frame_cycle0)));
        else fail("report accepted before the time base is aligned, which is not modelled");
      end
      notice_cycle();
      if (m_map_tvalid && beat_index == 0 && !header_shown) begin
        header_shown = 1;
        header_frame = frame;
      end
      if (m_map_tvalid && m_map_tready) begin
        map_beat(m_map_tdata, m_map_tlast);
        if (m_map_tlast) header_shown = 0;
      end
      check_strobe(0, brx_reset, brx_reset_lane, brx_profile);
      check_strobe(1, brx_lock_open, brx_lock_open_lane, 2'd0);
      check_strobe(2, brx_lock_close, brx_lock_close_lane, 2'd0);
      if (!brx_reset && brx_profile != 0) fail("brx_profile not zero while brx_reset is low");
    end
    cycle++;
  end

  // REGISTER WRITES
  // Writes are mirrored into the model when their OKAY response is accepted.
  bit [11:0] write_addr;
  bit [31:0] write_data;

  always @(posedge s_axil_aclk) begin
    if (s_axil_awvalid && s_axil_awready) write_addr = s_axil_awaddr;
    if (s_axil_wvalid && s_axil_wready) write_data = s_axil_wdata;
    if (s_axil_bvalid && s_axil_bready && s_axil_bresp == 2'b00 && !rst)
      model.ref_write_reg(write_addr, write_data);
  end

  // END OF TEST
  function automatic int final_check();
    for (int k = 0; k < 3; k++)
      foreach (expected[k][i])
        if (expected[k][i].cycle < cycle)
          fail($sformatf("strobe kind %0d of frame %0d word %0d never fired", k,
                         expected[k][i].frame, expected[k][i].word));
    if (model.maps.size() != 0 && model.maps[0].abort_cycle + ABORT_SLACK < cycle)
      fail($sformatf("map %0d neither delivered nor aborted", model.maps[0].frame));
    if (model.kept && !model.kept_discarded)
      fail($sformatf("the kept cutoff of frame %0d never got its map", model.kept_frame));
    if (model.errors != 0) fail($sformatf("%0d model call errors", model.errors));
    $display("pk_sb: %0d maps delivered, %0d aborted, %0d records, %0d strobes, %0d errors",
             maps_delivered, maps_aborted, records_checked, strobes_checked, errors);
    return errors;
  endfunction

  initial begin
    cycle = 0;
    errors = 0;
    messages = 0;
    notices_seen = 0;
    strobes_expected = 0;
    strobes_late = '{0, 0, 0};
    modelled = 0;
    ntc_ready_errors = 0;
    ntc_open = 0;
    frame_cycle0 = 0;
    next_cycle0 = frame_length(0);
    strobe_held = 0;
    strobe_realigns = 0;
    realign_cycle = -1;
    readout_end = 0;
    cutoff_cycle0 = -1;
    cutoff_block = 0;
    trailer_at_slip = 0;
  end

endmodule
