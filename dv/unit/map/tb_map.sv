// Unit testbench of pk_map with a time base, a plan model and a framer.
`timescale 1ns / 1ps
`include "pk_defs.vh"

module tb_map;

  localparam int FRAMES = 26;
  localparam int READY_CYCLES = 53000;

  logic m_map_tready = 1'b0;  // driven by the framer

`include "dv/unit/map/tb_map_common.svh"

  // MAP BOOK-KEEPING, BY FRAME NUMBER
  bit [63:0] recs[int][$];
  bit [`PK_BURST_W-1:0] descs[int][$];
  longint abort_word[int];
  bit opened[int], closed[int], delivered[int], dead[int], done_seen[int], aborted[int];
  bit slipped[int];
  int n_sent = 0, n_abort = 0, n_deadline = 0, n_empty_abort = 0, n_reads = 0;
  int n_stat_reads = 0;
  int n_partial = 0, n_odd_last = 0, n_clash = 0, n_flush_flight = 0;
  int n_full_rate = 0;
  int stall_from = -1, stall_to = -1;
  int ready_pct = 100;
  int slow_close_frame = -1;
  int fixed_recs[int];  // record count of a directed map
  bit dense[int];  // a record in every cycle
  int full_rate[int];  // one beat a cycle from the first record (1) or from the header (2)
  int expect_frame = 2;
  int slip_frame = -1;

  // PLAN MODEL
  task automatic plan_run(int frame, bit big);
    int n_rec = big ? 700 : ($urandom_range(0, 9) == 0) ? 0 : $urandom_range(1, 700);
    int n_desc;
    int r = 0, d = 0;
    if (fixed_recs.exists(frame)) n_rec = fixed_recs[frame];
    n_desc = (n_rec > 512) ? $urandom_range(0, 512) : $urandom_range(0, n_rec);
    repeat ($urandom_range(10, 600)) @(negedge clk);
    recs[frame] = {};
    descs[frame] = {};
    abort_word[frame] = longint'(frame) * FRAME - cfg_abort_lead;
    map_open = 1'b1;
    map_tag = 3'(frame);
    map_frame = 32'(frame);
    opened[frame] = 1;
    @(negedge clk);
    map_open = 1'b0;
    while (r < n_rec || d < n_desc) begin
      rec_valid   = 1'b0;
      burst_valid = 1'b0;
      if (r < n_rec && (dense[frame] || $urandom_range(0, 3) != 0)) begin
        rec_valid = 1'b1;
        rec_data  = {$urandom(), $urandom()};
        recs[frame].push_back(rec_data);
        r++;
      end
      if (d < n_desc && (dense[frame] || $urandom_range(0, 2) == 0)) begin
        burst_valid = 1'b1;
        burst_data  = {$urandom(), $urandom(), $urandom(), $urandom()};
        descs[frame].push_back(burst_data);
        d++;
      end
      @(negedge clk);
    end
    rec_valid   = 1'b0;
    burst_valid = 1'b0;
    if (frame == slow_close_frame) begin
      while (!(cur_frame == frame - 2 && fcyc > 64000)) @(negedge clk);
    end
    map_close = 1'b1;
    closed[frame] = 1;
    @(negedge clk);
    map_close = 1'b0;
  endtask

  // FRAMER
  always @(negedge clk) begin
    m_map_tready = ($urandom_range(0, 99) < ready_pct) &&
        !(cycle >= stall_from && cycle < stall_to);
  end

  // MAP CHECKER
  bit in_map = 0;
  int cur_map;
  bit [63:0] got[$];
  bit trailer_seen_valid = 0;
  longint trailer_first_word;
  longint first_rec_cycle;
  longint header_cycle;

  always @(posedge clk) begin
    if (!rst && m_map_tvalid && m_map_tlast && !trailer_seen_valid) begin
      trailer_seen_valid = 1;
      trailer_first_word = abs_word;
      if (m_map_tdata[`PK_REC_ABORT] && abs_word < abort_word[cur_map] && !dead[cur_map]) begin
        $display("ERROR map %0d: abort trailer before the abort point", cur_map);
        errors++;
      end
    end
    if (!rst && m_map_tvalid && m_map_tready) begin
      if (!in_map) begin
        in_map <= 1;
        cur_map = int'(m_map_tdata[31:0]);
        header_cycle = cycle;
        got.delete();
        got.push_back(m_map_tdata);
        if (m_map_tdata[63:60] != `PK_RT_HEADER || m_map_tdata[59:32] != 0) begin
          $display("ERROR header %h", m_map_tdata);
          errors++;
        end
        if (cur_map != expect_frame) begin
          $display("ERROR map of frame %0d, expected %0d", cur_map, expect_frame);
          errors++;
        end
        expect_frame = cur_map + 1;
      end else if (!m_map_tlast) begin
        int i;
        i = got.size() - 1;
        if (i == 0) first_rec_cycle = cycle;
        if (i >= recs[cur_map].size() || recs[cur_map][i] != m_map_tdata) begin
          $display("ERROR map %0d record %0d: %h", cur_map, i, m_map_tdata);
          errors++;
        end
        got.push_back(m_map_tdata);
      end else begin
        check_trailer(m_map_tdata);
        in_map <= 0;
        trailer_seen_valid = 0;
      end
    end
    if (!rst && !sys_ready && m_map_tvalid) begin
      $display("ERROR tvalid before sys_ready");
      errors++;
    end
  end

  function automatic void check_trailer(bit [63:0] t);
    bit ab = t[`PK_REC_ABORT];
    int count = got.size() - 1;
    if (t[63:60] != `PK_RT_TRAILER || t[58:48] != 0) begin
      $display("ERROR map %0d trailer %h", cur_map, t);
      errors++;
    end
    if (t[47:32] != 16'(count)) begin
      $display("ERROR map %0d count %0d, sent %0d", cur_map, t[47:32], count);
      errors++;
    end
    if (t[31:0] != crc_beats(got)) begin
      $display("ERROR map %0d crc %h, expected %h", cur_map, t[31:0], crc_beats(got));
      errors++;
    end
    if (!ab && count != recs[cur_map].size()) begin
      $display("ERROR map %0d delivered with %0d of %0d records", cur_map, count,
               recs[cur_map].size());
      errors++;
    end
    // A trailer already presented at the abort point is held and may still go.
    if (!ab && !dead[cur_map] && trailer_first_word > abort_word[cur_map] + 4) begin
      $display("ERROR map %0d delivered after its abort point", cur_map);
      errors++;
    end
    // A full-rate map takes one cycle a beat.
    if (full_rate.exists(cur_map)) begin
      longint from = (full_rate[cur_map] == 2) ? header_cycle + 1 : first_rec_cycle;
      if (ab || count == 0 || cycle - from != longint'(count)) begin
        $display("ERROR map %0d: %0d records in %0d cycles at full tready", cur_map, count,
                 cycle - from);
        errors++;
      end else begin
        n_full_rate++;
      end
    end
    if (!ab && count % 4 != 0) n_partial++;
    $display("map %0d: %0d of %0d records, abort %0d, dead %0d, trailer word %0d, abort point %0d",
        cur_map, count, recs[cur_map].size(), ab, dead[cur_map], trailer_first_word,
        abort_word[cur_map]);
    if (ab) begin
      n_abort++;
      aborted[cur_map] = 1;
      if (count == 0) n_empty_abort++;
    end else begin
      n_sent++;
      delivered[cur_map] = 1;
    end
  endfunction

  // DONE, EVENTS AND SLOT STATES
  int done_frame = 2;
  int done_check_frame = -1;
  always @(posedge clk) begin
    if (!rst && done_valid) begin
      bit exp_ab;
      exp_ab = aborted[done_frame] || dead[done_frame];
      if (done_tag != 3'(done_frame) || done_aborted != exp_ab || ev_sent == exp_ab ||
          ev_abort != exp_ab) begin
        $display("ERROR done of frame %0d: tag %0d aborted %0d sent %0d abort %0d", done_frame,
                 done_tag, done_aborted, ev_sent, ev_abort);
        errors++;
      end
      done_seen[done_frame] = 1;
      done_check_frame <= done_frame;
      done_frame++;
    end else if (!rst && (ev_sent || ev_abort)) begin
      $display("ERROR event without done");
      errors++;
    end
    if (!rst && !done_valid && done_frame == 2 && (done_aborted || done_tag != 3'd0)) begin
      $display("ERROR done fields off their reset values before the first done");
      errors++;
    end
    if (!rst && done_check_frame >= 0) begin
      bit [1:0] st;
      bit [1:0] want;
      st   = slot_state[2*(done_check_frame%4)+:2];
      want = (aborted[done_check_frame] || dead[done_check_frame]) ? 2'd3 : 2'd2;
      if (st != want || slot_tag[3*(done_check_frame%4)+:3] != 3'(done_check_frame)) begin
        $display("ERROR slot of frame %0d state %0d, expected %0d", done_check_frame, st, want);
        errors++;
      end
      if (want == 2 && slot_bursts[10*(done_check_frame%4)+:10] !=
          10'(descs[done_check_frame].size())) begin
        $display("ERROR slot of frame %0d bursts %0d", done_check_frame,
                 slot_bursts[10*(done_check_frame%4)+:10]);
        errors++;
      end
      done_check_frame <= -1;
    end
    // A slot is free from the start of the frame two after its own.
    if (!rst && fcyc == 5 && cur_frame >= 2 && opened.exists(cur_frame - 2)) begin
      if (slot_state[2*((cur_frame-2)%4)+:2] != 0) begin
        $display("ERROR slot of frame %0d not freed", cur_frame - 2);
        errors++;
      end
    end
  end

  // DEADLINE
  bit dl_expect = 0;
  always @(posedge clk) begin
    if (!rst) begin
      if (ev_deadline != dl_expect) begin
        $display("ERROR ev_deadline %0d in frame %0d, expected %0d", ev_deadline, cur_frame,
                 dl_expect);
        errors++;
      end
      if (ev_deadline) n_deadline++;
      dl_expect <= tb_deadline && !delivered[cur_frame+2];
    end
  end

  // RING READS
  bit [1:0] rd_pipe = 0;
  bit [`PK_BURST_W-1:0] rd_want[3];
  always @(negedge clk) begin
    ring_rd_en = 1'b0;
    if (!rst && $urandom_range(0, 3) == 0) begin
      int s;
      int f;
      int c;
      s = $urandom_range(0, 3);
      f = -1;
      for (int k = 0; k < 8; k++) begin
        c = cur_frame - 5 + k;
        if (c >= 0 && c % 4 == s && slot_tag[3*s+:3] == 3'(c) && descs.exists(c)) f = c;
      end
      if (f >= 0 && slot_state[2*s+:2] == 2 && descs[f].size() != 0) begin
        int idx;
        idx = $urandom_range(0, descs[f].size() - 1);
        ring_rd_en = 1'b1;
        ring_rd_slot = 2'(s);
        ring_rd_index = 9'(idx);
        rd_want[0] = descs[f][idx];
        if (idx == descs[f].size() - 1 && idx % 2 == 0) n_odd_last++;
      end
    end
  end

  always @(posedge clk) begin
    rd_pipe <= {rd_pipe[0], ring_rd_en};
    rd_want[1] <= rd_want[0];
    rd_want[2] <= rd_want[1];
    if (rd_pipe[1]) begin
      n_reads++;
      if (ring_rd_data != rd_want[2]) begin
        $display("ERROR ring read %h, expected %h", ring_rd_data, rd_want[2]);
        errors++;
      end
    end
  end

  // RECORD READS OF THE STATISTICS
  // A request is held until granted, and the record comes two cycles after
  // the grant, for one cycle.
  bit [2:0] stat_pipe = 0;
  bit [63:0] stat_want[3];
  bit [2:0] stat_blind = 0;
  always @(negedge clk) begin
    // A read of the slot being written, whose data is not checked, meets the
    // row writes of the open map. The writer must never wait for it.
    if (!rst && !stat_ring_rd_en && $urandom_range(0, 15) == 0) begin
      stat_ring_rd_en = 1'b1;
      stat_ring_rd_slot = dut.wr_slot_reg;
      stat_ring_rd_index = 10'($urandom_range(0, 1023));
      stat_blind[0] = 1'b1;
    end
    if (!rst && !stat_ring_rd_en && $urandom_range(0, 2) == 0) begin
      int s;
      int f;
      int c;
      s = $urandom_range(0, 3);
      f = -1;
      for (int k = 0; k < 8; k++) begin
        c = cur_frame - 5 + k;
        if (c >= 0 && c % 4 == s && slot_tag[3*s+:3] == 3'(c) && recs.exists(c)) f = c;
      end
      if (f >= 0 && slot_state[2*s+:2] == 2 && recs[f].size() != 0) begin
        int idx;
        idx = $urandom_range(0, recs[f].size() - 1);
        stat_ring_rd_en = 1'b1;
        stat_ring_rd_slot = 2'(s);
        stat_ring_rd_index = 10'(idx);
        stat_want[0] = recs[f][idx];
        stat_blind[0] = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    stat_pipe <= {stat_pipe[1:0], stat_ring_rd_en && stat_ring_rd_gnt};
    stat_want[1] <= stat_want[0];
    stat_want[2] <= stat_want[1];
    stat_blind[1] <= stat_blind[0];
    stat_blind[2] <= stat_blind[1];
    if (stat_ring_rd_en && stat_ring_rd_gnt) stat_ring_rd_en <= 1'b0;
    if (stat_pipe[1] && !stat_blind[2]) begin
      n_stat_reads++;
      if (stat_ring_rd_data != stat_want[2]) begin
        $display("ERROR record read %h, expected %h", stat_ring_rd_data, stat_want[2]);
        errors++;
      end
    end
  end

  // SLIP
  // Slip in a cycle that issues a row read, so the flush meets the row in flight.
  task automatic slip_on_read();
    do begin
      @(negedge clk);
      #0.2;
    end while (!(dut.rd_issue && dut.ser_state_reg == 3'd2 && dut.sent_reg > 11'd8));
    tb_slip = 1'b1;
    foreach (opened[f]) if (!done_seen[f] || f >= cur_frame - 1) dead[f] = 1;
    @(negedge clk);
    tb_slip = 1'b0;
    @(negedge clk);
    @(negedge clk);
    for (int s = 0; s < 4; s++) begin
      if (slot_state[2*s+:2] == 1 || slot_state[2*s+:2] == 2) begin
        $display("ERROR slot %0d state %0d after the slip", s, slot_state[2*s+:2]);
        errors++;
      end
    end
  endtask

  // RING PORT CASES
  always @(posedge clk) begin
    if (!rst) begin
      if (dut.stat_ring_rd_en && dut.stat_clash && !dut.rd_issue) n_clash++;
      if (dut.flush && dut.row_flight_reg) n_flush_flight++;
    end
  end

  // SCENARIO
  // Frame n plans frame n+2. Per frame: framer readiness, stalls, a slow
  // plan, a larger abort lead and a slip.
  task automatic frame_setup(int n);
    ready_pct = (n % 3 == 0) ? 100 : $urandom_range(20, 95);
    cfg_abort_lead = 18'd12000;
    case (n)
      4: begin
        // Stall in the middle of the map through its abort point.
        ready_pct  = 10;
        stall_from = int'(cycle) + 3000;
        stall_to   = int'(cycle) + 66667 + 15000;
      end
      6: begin
        // Records in every cycle, streamed while they are written.
        fixed_recs[n+2] = 700;
        dense[n+2] = 1;
        full_rate[n+2] = 1;
      end
      9: begin
        // Abort point in frame n, before the plan closes the map.
        // Three records stay in the gather register until the close, so
        // nothing is read before the abort.
        cfg_abort_lead   = 18'd105000;
        slow_close_frame = n + 2;
        fixed_recs[n+2]  = 3;
      end
      13: begin
        ready_pct  = 30;
        stall_from = int'(cycle) + 2600;
        stall_to   = int'(cycle) + 5000;
      end
      14: begin
        // A row of the map flushed by the slip would show up here.
        fixed_recs[n+2] = 700;
      end
      17: begin
        // Long backpressure, delivered late but before the abort point.
        stall_from = int'(cycle) + 400;
        stall_to   = int'(cycle) + 30000;
      end
      21: begin
        // The next map is closed before this one leaves the stall.
        ready_pct  = 100;
        stall_from = int'(cycle) + 300;
        stall_to   = int'(cycle) + 66667 + 5000;
      end
      22: begin
        ready_pct = 100;
        fixed_recs[n+2] = 700;
        full_rate[n+2] = 2;
      end
      default: ;
    endcase
  endtask

  initial begin
    test_name = "unit_map";
    seed_random();
    if (crc_bytes(
            '{8'h31, 8'h32, 8'h33, 8'h34, 8'h35, 8'h36, 8'h37, 8'h38, 8'h39}
        ) != 32'hCBF4_3926) begin
      $display("FAIL unit_map: testbench CRC function");
      $finish;
    end
    leave_reset();
    if (!map_init_done) begin
      $display("ERROR map_init_done low after reset");
      errors++;
    end
    fork
      begin
        repeat (READY_CYCLES) @(negedge clk);
        sys_ready = 1'b1;
      end
      for (int n = 0; n < FRAMES; n++) begin
        while (!(cur_frame == n && fcyc == CUTOFF)) @(negedge clk);
        frame_setup(n);
        fork
          plan_run(n + 2, n == 4 || n == 13);
          if (n == 13) begin
            repeat (1500) @(negedge clk);
            slip_frame = n + 2;
            slip_on_read();
          end
        join
      end
    join
    while (cur_frame < FRAMES + 2) @(negedge clk);
    $display(
        "maps sent %0d, aborted %0d (%0d before any record), deadline events %0d, ring reads %0d, record reads %0d",
        n_sent, n_abort, n_empty_abort, n_deadline, n_reads, n_stat_reads);
    if (done_frame != FRAMES + 2) begin
      $display("ERROR %0d maps done, expected %0d", done_frame - 2, FRAMES);
      errors++;
    end
    $display(
        "partial rows %0d, odd last bursts read %0d, statistics reads held by a write %0d, flushes with a read in flight %0d, full-rate maps %0d",
        n_partial, n_odd_last, n_clash, n_flush_flight, n_full_rate);
    if (n_abort < 3 || n_empty_abort < 1 || n_abort - n_empty_abort < 2 || n_deadline < 2 ||
        n_reads == 0 || n_stat_reads == 0) begin
      $display("ERROR scenario did not reach aborts, deadlines and ring reads");
      errors++;
    end
    if (n_partial == 0 || n_odd_last == 0 || n_clash == 0 || n_flush_flight == 0 || n_full_rate != 2) begin
      $display("ERROR scenario did not reach every ring port case");
      errors++;
    end
    report_result();
  end

endmodule
