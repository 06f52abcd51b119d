`timescale 1ns / 1ps
`include "pk_defs.vh"

module tb_map_late;

  localparam int FRAMES = 10;

  logic m_map_tready = 1'b1;  // driven by the framer

`include "dv/unit/map/tb_map_common.svh"

  // WAITS, FROM ONE NEGATIVE EDGE TO THE CYCLE SAMPLED AT THE NEXT POSITIVE ONE
  task automatic wait_cycle(int frame, int frame_cycle);
    while (!(cur_frame == frame && fcyc == frame_cycle)) @(negedge clk);
  endtask

  task automatic wait_last_cycle(int frame);
    while (!(cur_frame == frame && steps_next())) @(negedge clk);
  endtask

  // PLAN DRIVER
  bit [63:0] recs[int][$];
  bit opened[int];
  int open_frame[int];
  longint open_cycle[int];

  task automatic open_map(int t, int records, int bursts);
    recs[t] = {};
    map_open = 1'b1;
    map_tag = 3'(t);
    map_frame = 32'(t);
    opened[t] = 1;
    open_frame[t] = cur_frame;
    open_cycle[t] = cycle;
    @(negedge clk);
    map_open = 1'b0;
    for (int i = 0; i < records || i < bursts; i++) begin
      rec_valid = i < records;
      rec_data = {$urandom(), $urandom()};
      if (rec_valid) recs[t].push_back(rec_data);
      burst_valid = i < bursts;
      burst_data = {$urandom(), $urandom(), $urandom(), $urandom()};
      @(negedge clk);
    end
    rec_valid = 1'b0;
    burst_valid = 1'b0;
    map_close = 1'b1;
    @(negedge clk);
    map_close = 1'b0;
  endtask

  // MAP MONITOR
  bit in_map = 0;
  int shown_map = -1;
  bit [63:0] got[$];
  bit delivered[int], aborted[int];
  int records_sent[int];
  longint done_cycle[int];
  int done_frame[int];
  int done_fcyc[int];

  always @(posedge clk) begin
    if (!rst && m_map_tvalid && !in_map && m_map_tdata[63:60] == `PK_RT_HEADER)
      shown_map = int'(m_map_tdata[31:0]);
    if (!rst && m_map_tvalid && m_map_tready) begin
      if (!in_map) begin
        in_map = 1;
        got.delete();
        if (m_map_tdata[63:60] != `PK_RT_HEADER || m_map_tdata[59:32] != 0)
          error($sformatf("header %h", m_map_tdata));
        got.push_back(m_map_tdata);
      end else if (!m_map_tlast) begin
        got.push_back(m_map_tdata);
      end else begin
        int t;
        int count;
        bit same;
        t = int'(got[0][31:0]);
        count = got.size() - 1;
        same = recs.exists(t) && count == recs[t].size();
        for (int i = 0; same && i < count; i++) same = got[i+1] == recs[t][i];
        if (m_map_tdata[63:60] != `PK_RT_TRAILER || m_map_tdata[58:48] != 0 ||
            m_map_tdata[47:32] != 16'(count) || m_map_tdata[31:0] != crc_beats(got))
          error($sformatf("map %0d trailer %h after %0d records", t, m_map_tdata, count));
        if (!m_map_tdata[`PK_REC_ABORT] && !same)
          error($sformatf("map %0d delivered with the wrong records", t));
        if (m_map_tdata[`PK_REC_ABORT]) aborted[t] = 1;
        else delivered[t] = 1;
        records_sent[t] = count;
        done_cycle[t] = cycle;
        done_frame[t] = cur_frame;
        done_fcyc[t] = fcyc;
        $display("map %0d: opened in frame %0d, %0d records sent, abort %0d, done in frame %0d cycle %0d",
                 t, open_frame.exists(t) ? open_frame[t] : -1, count, m_map_tdata[`PK_REC_ABORT],
                 cur_frame, fcyc);
        in_map = 0;
      end
    end
  end

  // FRAMER
  // The trailer of a map in hold_frame is held until that frame reaches the
  // cycle in hold_cycle.
  int hold_frame[int];
  int hold_cycle[int];

  always @(negedge clk) begin
    m_map_tready = !(m_map_tvalid && m_map_tlast && hold_frame.exists(shown_map) &&
                     !(cur_frame == hold_frame[shown_map] && fcyc == hold_cycle[shown_map]));
  end

  // DONE AND EVENTS
  // A map in killed had its trailer at the framer when a slip came, so its
  // frame is not sent although the trailer carries no abort bit.
  int done_sent[int], done_abort[int];
  bit [1:0] done_state[int];
  bit killed[int];

  always @(posedge clk) begin
    if (!rst && done_valid) begin
      int t;
      bit not_sent;
      t = -1;
      foreach (done_cycle[f]) if (done_cycle[f] == cycle - 1) t = f;
      not_sent = aborted.exists(t) || killed.exists(t);
      if (t < 0 || done_tag != 3'(t) || done_aborted != not_sent || ev_sent != !not_sent ||
          ev_abort != not_sent)
        error($sformatf("done of map %0d: tag %0d aborted %0d sent %0d abort %0d", t, done_tag,
                        done_aborted, ev_sent, ev_abort));
      else if (ev_sent) done_sent[t]++;
      else done_abort[t]++;
      if (t >= 0) done_state[t] = kept_state_of(t);
    end else if (!rst && (ev_sent || ev_abort)) begin
      error("event without done");
    end
  end

  // DEADLINE
  // A frame counts when its map has not been delivered in a cycle before the
  // deadline of the frame that plans it.
  bit dl_pending = 0;
  int dl_frame;
  int deadline_events[int];

  always @(posedge clk) begin
    if (!rst) begin
      if (dl_pending) begin
        bit want;
        want = !(delivered.exists(dl_frame + 2) && done_cycle[dl_frame+2] < cycle - 1);
        if (ev_deadline != want)
          error($sformatf("ev_deadline %0d at the deadline of frame %0d, expected %0d", ev_deadline,
                          dl_frame, want));
        if (ev_deadline) deadline_events[dl_frame+2]++;
      end else if (ev_deadline) begin
        error($sformatf("ev_deadline in frame %0d cycle %0d", cur_frame, fcyc));
      end
      dl_pending <= tb_deadline;
      dl_frame <= cur_frame;
    end
  end

  // SLOT OF A FRAME
  function automatic bit [1:0] state_of(int t);
    return slot_state[2*(t%4)+:2];
  endfunction

  // State of the slot inside pk_map, which slot_state shows as empty from two
  // frames behind.
  function automatic bit [1:0] kept_state_of(int t);
    return dut.state_reg[t%4];
  endfunction

  function automatic bit holds(int t);
    return slot_tag[3*(t%4)+:3] == 3'(t);
  endfunction

  function automatic void expect_delivered(int t);
    if (!delivered.exists(t) || done_sent[t] != 1 || done_state[t] != 2'd2)
      error($sformatf("map %0d not delivered once", t));
  endfunction

  // Dead at its open, so sent at once as a header and an aborted trailer.
  function automatic void expect_dead(int t);
    if (!aborted.exists(t) || records_sent[t] != 0 || done_abort[t] != 1 || delivered.exists(t))
      error($sformatf("map %0d not sent as a header and an aborted trailer", t));
    else if (done_cycle[t] - open_cycle[t] > 2000)
      error($sformatf("map %0d aborted %0d cycles after its open", t, done_cycle[t] - open_cycle[t]));
    if (done_state[t] != 2'd3) error($sformatf("slot of map %0d not dead when sent", t));
  endfunction

  function automatic void expect_deadline(int t, int count);
    int seen = deadline_events.exists(t) ? deadline_events[t] : 0;
    if (seen != count)
      error($sformatf("%0d deadline events for frame %0d, expected %0d", seen, t, count));
  endfunction

  // CASE STEPS
  // Map t, opened at the cutoff of frame t - 2
  task automatic plan_on_time(int t);
    wait_cycle(t - 2, CUTOFF);
    open_map(t, 20, 8);
  endtask

  // A larger map opened now. Right after its open the slot of map t is
  // planned when live is set, and dead otherwise.
  task automatic open_checked(int t, bit live);
    bit [1:0] want = live ? 2'd1 : 2'd3;
    fork
      open_map(t, 40, 12);
      begin
        @(negedge clk);
        if (!holds(t) || state_of(t) != want)
          error($sformatf("slot of map %0d state %0d tag %0d after its open, expected %0d", t,
                          state_of(t), slot_tag[3*(t%4)+:3], want));
      end
    join
  endtask

  // CASES
  // The map of frame t opened from the last cycle of frame t - 2 is live and
  // delivered, and the one opened in the first cycle of frame t - 1 or later
  // in frame t is dead.
  task automatic case_open();
    plan_on_time(2);
    plan_on_time(3);
    wait_last_cycle(2);
    open_checked(4, 1);
    wait_cycle(4, 0);
    open_checked(5, 0);
    wait_cycle(6, 2000);
    open_checked(6, 0);
    plan_on_time(9);
    wait_cycle(8, 5000);
    expect_delivered(4);
    expect_dead(5);
    expect_dead(6);
    expect_delivered(9);
  endtask

  // Maps opened after the deadline, or still at the framer then, count.
  task automatic case_deadline();
    plan_on_time(2);
    plan_on_time(3);
    wait_cycle(2, DEADLINE + 50);
    open_map(4, 20, 8);
    hold_frame[5] = 3;
    hold_cycle[5] = DEADLINE + 10;
    hold_frame[6] = 4;
    hold_cycle[6] = DEADLINE;
    hold_frame[7] = 5;
    hold_cycle[7] = DEADLINE - 1;
    for (int t = 5; t <= 9; t++) plan_on_time(t);
    wait_cycle(8, 5000);
    for (int t = 2; t <= 9; t++) expect_delivered(t);
    expect_deadline(2, 0);
    expect_deadline(3, 0);
    expect_deadline(4, 1);
    expect_deadline(5, 1);
    expect_deadline(6, 1);
    expect_deadline(7, 0);
    expect_deadline(8, 0);
    if (done_frame[6] != 4 || done_fcyc[6] != DEADLINE || done_frame[7] != 5 ||
        done_fcyc[7] != DEADLINE - 1)
      error("the trailers of maps 6 and 7 were not taken on the cycles asked for");
  endtask

  // Frames without any map count as well.
  task automatic case_none();
    plan_on_time(2);
    plan_on_time(3);
    plan_on_time(6);
    plan_on_time(9);
    wait_cycle(8, 5000);
    expect_delivered(6);
    expect_delivered(9);
    expect_deadline(2, 0);
    expect_deadline(3, 0);
    expect_deadline(4, 1);
    expect_deadline(5, 1);
    expect_deadline(6, 0);
    expect_deadline(7, 1);
    expect_deadline(8, 1);
    expect_deadline(9, 0);
  endtask

  // Slots freed without a frame cycle 0. A slip in cycle 0 of frame 4 must
  // still free the slot of map 2, a realign from frame 4 into frame 5 must free
  // the slot of map 3, and the slot of map 7, held at the framer into frame 9,
  // must be freed as soon as its trailer is taken.
  function automatic void expect_free(int t, string when);
    if (kept_state_of(t) != 2'd0)
      error($sformatf("slot of map %0d state %0d %s, expected empty", t, kept_state_of(t), when));
  endfunction

  task automatic case_free();
    for (int t = 2; t <= 5; t++) plan_on_time(t);

    // Slip
    wait_cycle(4, 0);
    tb_slip = 1'b1;
    @(negedge clk);
    tb_slip = 1'b0;
    @(negedge clk);
    expect_free(2, "after a slip in frame cycle 0");
    for (int t = 3; t <= 5; t++)
      if (state_of(t) != 2'd3) error($sformatf("slot of map %0d not dead after the slip", t));

    // Realign
    wait_cycle(4, 20000);
    frame_jump = 1;
    @(negedge clk);
    frame_jump = 0;
    if (cur_frame != 5 || fcyc == 0) error("the realign did not enter frame 5 in mid-frame");
    @(negedge clk);
    expect_free(3, "after the realign into frame 5");
    if (!holds(4) || state_of(4) != 2'd3) error("slot of map 4 changed by the realign");

    // Map queued at the start of its frame plus two
    hold_frame[7] = 9;
    hold_cycle[7] = 1000;
    plan_on_time(7);
    wait_cycle(9, 500);
    if (!holds(7) || kept_state_of(7) != 2'd1) error("slot of map 7 freed while still queued");
    if (state_of(7) != 2'd0) error("slot of map 7 not shown empty two frames after its own");
    wait_cycle(9, 1005);
    expect_delivered(7);
    expect_free(7, "after its trailer left in frame 9");
    for (int t = 2; t <= 5; t++) expect_delivered(t);
  endtask

  // A burst of seven slips while the trailer of map 5 is held at the framer
  // takes the frame number six past it, beyond the reach of its 3-bit tag.
  // Its slot must not stand for frame 13, which has the same tag, neither
  // while the map is queued nor after the trailer is taken, when it must be
  // freed.
  task automatic case_far();
    for (int t = 2; t <= 4; t++) plan_on_time(t);
    hold_frame[5] = 11;
    hold_cycle[5] = 3000;
    plan_on_time(5);

    // Slips
    wait_cycle(4, 1000);
    killed[5] = 1;
    frame_jump = 1;
    tb_slip = 1'b1;
    repeat (7) @(negedge clk);
    frame_jump = 0;
    tb_slip = 1'b0;
    if (cur_frame != 11) error($sformatf("the slips left frame %0d, expected 11", cur_frame));
    wait_cycle(11, 2990);
    if (!m_map_tvalid || !holds(5) || kept_state_of(5) != 2'd3)
      error("slot of map 5 not dead and kept while its trailer is held");
    if (holds(13) && state_of(13) != 2'd0)
      error($sformatf("slot of map 5 stands for frame 13 in state %0d while queued", state_of(13)));

    // Trailer taken
    wait_cycle(11, 3005);
    expect_free(5, "after its trailer left in frame 11");
    wait_cycle(13, 100);
    if (holds(13) && state_of(13) != 2'd0)
      error($sformatf("slot of map 5 stands for frame 13 in state %0d", state_of(13)));
    for (int t = 2; t <= 4; t++) expect_delivered(t);
    if (!done_abort.exists(5) || done_abort[5] != 1 || done_sent.exists(5))
      error("map 5 not reported once as not sent");
  endtask

  // The trailer of map 4 is taken in the cycle of a slip, so its frame is not
  // sent, and that of map 5 one cycle before a slip, so it is delivered.
  task automatic slip_at(int frame, int frame_cycle);
    wait_cycle(frame, frame_cycle);
    tb_slip = 1'b1;
    @(negedge clk);
    tb_slip = 1'b0;
  endtask

  task automatic case_slip_end();
    plan_on_time(2);
    plan_on_time(3);
    hold_frame[4] = 3;
    hold_cycle[4] = 10000;
    plan_on_time(4);
    killed[4] = 1;
    slip_at(3, 10000);
    @(negedge clk);
    if (!done_abort.exists(4) || done_sent.exists(4)) error("map 4 not reported as not sent");
    if (kept_state_of(4) != 2'd3) error("slot of map 4 not dead after a trailer taken in the slip cycle");

    hold_frame[5] = 4;
    hold_cycle[5] = 1000;
    plan_on_time(5);
    slip_at(4, 1001);
    @(negedge clk);
    if (!done_sent.exists(5) || done_state[5] != 2'd2) error("map 5 not delivered before the slip");
    if (state_of(5) != 2'd3) error("slot of map 5 not dead after the slip");
    expect_delivered(2);
    expect_delivered(3);
    wait_cycle(7, 100);
    for (int t = 4; t <= 5; t++) expect_free(t, "in frame 7");
  endtask

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "map_late_open";
    seed_random();
    leave_reset();
    sys_ready = 1'b1;
    case (test_name)
      "map_late_open": case_open();
      "map_late_deadline": case_deadline();
      "map_late_none": case_none();
      "map_late_free": case_free();
      "map_late_far": case_far();
      "map_late_slip_end": case_slip_end();
      default: error($sformatf("no case %s", test_name));
    endcase
    if (in_map || m_map_tvalid) error("a map is still at the framer");
    report_result();
  end

endmodule
