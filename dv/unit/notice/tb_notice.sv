// pk_notice against a transaction model of the notice store, its read-out and its lists.
`timescale 1ns / 1ps
`include "pk_defs.vh"

module tb_notice;

  localparam int FRAME_LEN = 400;
  localparam int CUTOFF = 300;
  localparam int SHORT_END = CUTOFF - 10;  // a frame cut short here skips its cutoff
  localparam int QUIET = 30;  // idle cycles before each count check
  localparam int FRAMES = 160;
  localparam int WATCHDOG = FRAMES * FRAME_LEN + 20000;
  localparam int SWEEP = 520;
  localparam logic [63:0] RSVD = `PK_NTC_RSVD_MASK;
  localparam int DROP_SETTLE = 120;  // cycles after a drop before the counts are compared

  // CLOCK AND DUT
  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic rst = 1'b1;
  logic sys_ready = 1'b0;
  logic notice_init_done;
  logic s_ntc_tvalid = 1'b0;
  logic s_ntc_tready;
  logic [63:0] s_ntc_tdata = '0;
  logic [31:0] tb_frame = 32'h0001_FFE0;
  logic [16:0] tb_fcyc = '0;
  logic tb_cutoff;
  logic tb_cutoff_soon = 1'b0;
  logic tb_cutoff_taken;
  logic cutoff_drop = 1'b0;
  logic [2047:0] cfg_pinned = '0;
  logic [159:0] cfg_pin_order = '0;
  logic [255:0] cfg_pin_onu = '0;
  logic [63:0] cfg_pin_prof = '0;
  logic [255:0] grant_en = '0;
  logic pin_valid;
  logic pin_ready = 1'b0;
  logic [16:0] pin_offset;
  logic [16:0] pin_words;
  logic [9:0] pin_alloc;
  logic [7:0] pin_onu;
  logic [1:0] pin_prof;
  logic pin_last;
  logic ev_ntc_accepted;
  logic [6:0] ev_ntc_miss;

  pk_notice dut (
      .clk             (clk),
      .rst             (rst),
      .sys_ready       (sys_ready),
      .notice_init_done(notice_init_done),
      .s_ntc_tvalid    (s_ntc_tvalid),
      .s_ntc_tready    (s_ntc_tready),
      .s_ntc_tdata     (s_ntc_tdata),
      .tb_frame        (tb_frame),
      .tb_cutoff       (tb_cutoff),
      .tb_cutoff_soon  (tb_cutoff_soon),
      .tb_cutoff_taken (tb_cutoff_taken),
      .cutoff_drop     (cutoff_drop),
      .cfg_pinned      (cfg_pinned),
      .cfg_pin_order   (cfg_pin_order),
      .cfg_pin_onu     (cfg_pin_onu),
      .cfg_pin_prof    (cfg_pin_prof),
      .grant_en        (grant_en),
      .pin_valid       (pin_valid),
      .pin_ready       (pin_ready),
      .pin_offset      (pin_offset),
      .pin_words       (pin_words),
      .pin_alloc       (pin_alloc),
      .pin_onu         (pin_onu),
      .pin_prof        (pin_prof),
      .pin_last        (pin_last),
      .ev_ntc_accepted (ev_ntc_accepted),
      .ev_ntc_miss     (ev_ntc_miss)
  );

  int errors = 0;
  int cycle = 0;

  task automatic fail(input string msg);
    errors++;
    if (errors <= 10) $display("ERROR cycle %0d: %s", cycle, msg);
  endtask

  // TIME BASE
  // In notice_drop a realign can enter the next frame at its cutoff, as
  // pk_tbase does with a CUTOFF of 0 or 1, at the cycle jump_at.
  int frame_end = FRAME_LEN - 1;
  int jump_at = -1;
  bit jump_now;
  assign tb_cutoff = (tb_fcyc == 17'(CUTOFF));
  assign tb_cutoff_taken = (tb_fcyc > 17'(CUTOFF));
  assign jump_now = (cycle + 1 == jump_at) && (tb_fcyc != 17'(frame_end));

  // the cutoff of the next cycle, registered as pk_tbase gives it
  always @(posedge clk)
    tb_cutoff_soon <= jump_now || ((tb_fcyc != 17'(frame_end)) && (tb_fcyc + 17'd1 == 17'(CUTOFF)));

  // PINNED TABLE
  bit en[32];
  int unsigned owner[32];
  int unsigned size[32];
  int unsigned offset[32];
  int unsigned onu[32];
  int unsigned prof[32];
  int order[32];

  function automatic void pack_table();
    int idx[$];
    for (int s = 0; s < 32; s++) begin
      cfg_pinned[s*64+:64] = '0;
      cfg_pinned[s*64+:17] = 17'(offset[s]);
      cfg_pinned[s*64+31] = en[s];
      cfg_pinned[s*64+32+:17] = 17'(size[s]);
      cfg_pinned[s*64+52+:10] = 10'(owner[s]);
      cfg_pin_onu[s*8+:8] = 8'(onu[s]);
      cfg_pin_prof[s*2+:2] = 2'(prof[s]);
      idx.push_back(s);
    end
    // Enabled slots by offset, then the disabled ones, as the commit check sorts them.
    idx.sort() with ((en[item] ? 0 : (1 << 24)) + offset[item] * 32 + item);
    for (int k = 0; k < 32; k++) begin
      order[k] = idx[k];
      cfg_pin_order[k*5+:5] = 5'(idx[k]);
    end
  endfunction

  function automatic bit offset_taken(input int s);
    for (int k = 0; k < 32; k++) if (k != s && offset[k] == offset[s]) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void random_slot(input int s);
    en[s] = ($urandom_range(0, 99) < 80);
    owner[s] = $urandom_range(0, 1023);
    size[s] = $urandom_range(0, 99) < 5 ? 0 : $urandom_range(1, 3000);
    // Offsets stay apart, as the overlap rule of the commit check keeps them.
    do begin
      offset[s] = $urandom_range(0, 99_000);
    end while (offset_taken(s));
    onu[s] = $urandom_range(0, 255);
    prof[s] = $urandom_range(0, 3);
  endfunction

  // MODEL
  int unsigned cell_demand[512];
  int unsigned cell_alloc[512];
  int unsigned cell_tag[512];
  logic [54:0] expect_q[$];  // beats of every list not yet taken, in order
  int expect_list[$];  // the list of each beat
  int list_order[$];  // lists not yet taken, oldest first
  int list_grants[int];  // grant beats of each list
  int next_list = 0;
  int ro_list = -1;  // list of the read-out in progress
  int ro_step = 32;  // next step of that read-out
  int unsigned ro_frame;
  bit ro_gave;  // the last step gave a grant beat
  int exp_accepted, obs_accepted;
  int exp_miss[7], obs_miss[7];
  int all_miss[7];  // over the whole test, across resets
  logic [255:0] run_grant_en;
  int last_cell = -1;
  int last_cell_cycle = -10;

  // Coverage of the cases the specification names.
  int cov_gap1, cov_gap2, cov_saturated, cov_edge15, cov_edge16, cov_last_cycle, cov_granted;
  int cov_ro_reassigned, cov_ro_expired, cov_rst_ready;
  int cov_cut_short, cov_drop_grants, cov_drop_behind, cov_drop_start, cov_drops, cov_abut;

  function automatic void model_reset();
    for (int i = 0; i < 512; i++) begin
      cell_demand[i] = 0;
      cell_alloc[i] = 0;
      cell_tag[i] = 0;
    end
    expect_q.delete();
    expect_list.delete();
    list_order.delete();
    list_grants.delete();
    ro_list = -1;
    ro_step = 32;
    exp_accepted = 0;
    obs_accepted = 0;
    for (int b = 0; b < 7; b++) begin
      exp_miss[b] = 0;
      obs_miss[b] = 0;
    end
    last_cell = -1;
  endfunction

  function automatic int owner_slot(input int unsigned alloc);
    for (int s = 0; s < 32; s++) if (en[s] && owner[s] == alloc) return s;
    return -1;
  endfunction

  function automatic void model_notice(input logic [63:0] beat, input int unsigned frame16,
                                       input int unsigned fcyc);
    int unsigned alloc = beat[11:0];
    int unsigned target = beat[31:16];
    int unsigned demand = beat[48:32];
    int unsigned open = (frame16 + ((fcyc >= CUTOFF) ? 3 : 2)) & 16'hFFFF;
    int unsigned distance = (target - open) & 16'hFFFF;
    int slot = (alloc < 1024) ? owner_slot(alloc) : -1;
    int place;
    exp_accepted++;
    if (((beat & RSVD) != 0) || slot < 0) begin
      exp_miss[`PK_NTC_NO_SLOT]++;
      return;
    end
    if (distance >= 32768) begin
      exp_miss[`PK_NTC_LATE]++;
      return;
    end
    if (distance >= 16) begin
      exp_miss[`PK_NTC_HORIZON]++;
      if (distance == 16) cov_edge16++;
      return;
    end
    if (distance == 15) cov_edge15++;
    if (distance == 0 && fcyc == CUTOFF - 1) cov_last_cycle++;
    place = (target % 16) * 32 + slot;
    if (place == last_cell && cycle - last_cell_cycle == 1) cov_gap1++;
    if (place == last_cell && cycle - last_cell_cycle == 2) cov_gap2++;
    last_cell = place;
    last_cell_cycle = cycle;
    if (cell_demand[place] != 0 && cell_tag[place] != target % 32) begin
      exp_miss[`PK_NTC_EXPIRED]++;
      cell_demand[place] = demand;
    end else if (cell_demand[place] != 0 && cell_alloc[place] != alloc) begin
      exp_miss[`PK_NTC_REASSIGNED]++;
      cell_demand[place] = demand;
    end else if (cell_demand[place] != 0) begin
      cell_demand[place] += demand;
      if (cell_demand[place] > 131071) begin
        cell_demand[place] = 131071;
        cov_saturated++;
      end
    end else begin
      cell_demand[place] = demand;
    end
    cell_alloc[place] = alloc;
    cell_tag[place] = target % 32;
  endfunction

  // The read-out is modelled one step per cycle, as the block issues it, so a
  // cutoff during a read-out ends that list at the step issued before it.
  function automatic void list_end();
    if (ro_list < 0) return;
    if (ro_gave) expect_q[expect_q.size()-1][54] = 1'b1;
    else begin
      expect_q.push_back({1'b1, 54'd0});
      expect_list.push_back(ro_list);
    end
    if (ro_step < 32) cov_cut_short++;
    ro_list = -1;
    ro_step = 32;
  endfunction

  function automatic void model_cutoff(input int unsigned frame, input bit swept);
    list_end();
    list_order.push_back(next_list);
    list_grants[next_list] = 0;
    if (!swept) begin
      // A cutoff inside the sweep reads nothing.
      expect_q.push_back({1'b1, 54'd0});
      expect_list.push_back(next_list);
    end else begin
      ro_list  = next_list;
      ro_step  = 0;
      ro_frame = frame;
    end
    next_list++;
  endfunction

  function automatic void model_step();
    int unsigned t = ro_frame + 2;
    int s = order[ro_step];
    int place = (t % 16) * 32 + s;
    int unsigned d = cell_demand[place];
    int unsigned w;
    ro_gave = 1'b0;
    if (d != 0) begin
      if (cell_tag[place] != t % 32) begin
        exp_miss[`PK_NTC_EXPIRED]++;
        cov_ro_expired++;
      end else if (!en[s] || owner[s] != cell_alloc[place]) begin
        exp_miss[`PK_NTC_REASSIGNED]++;
        cov_ro_reassigned++;
      end else if (!run_grant_en[onu[s]]) begin
        exp_miss[`PK_NTC_DISABLED]++;
      end else begin
        w = (d > size[s]) ? size[s] : d;
        if (d > size[s]) exp_miss[`PK_NTC_TRUNCATED]++;
        if (w != 0) begin
          expect_q.push_back({1'b0, 17'(offset[s]), 17'(w), 10'(cell_alloc[place]), 8'(onu[s]),
                              2'(prof[s])});
          expect_list.push_back(ro_list);
          list_grants[ro_list]++;
          ro_gave = 1'b1;
          cov_granted++;
        end
      end
      cell_demand[place] = 0;
    end
    ro_step++;
    if (ro_step == 32) list_end();
  endfunction

  // The list before the newest one is dropped, and each of its grants counts
  // as expired.
  task automatic model_drop();
    int gone;
    logic [54:0] keep_q[$];
    int keep_list[$];
    if (list_order.size() < 2) begin
      fail("drop with no kept list");
      return;
    end
    gone = list_order[list_order.size()-2];
    list_order.delete(list_order.size() - 2);
    exp_miss[`PK_NTC_EXPIRED] += list_grants[gone];
    if (list_grants[gone] != 0) cov_drop_grants++;
    if (list_order.size() >= 2) cov_drop_behind++;
    foreach (expect_q[i]) begin
      if (expect_list[i] != gone) begin
        keep_q.push_back(expect_q[i]);
        keep_list.push_back(expect_list[i]);
      end
    end
    expect_q = keep_q;
    expect_list = keep_list;
  endtask

  // STIMULUS HELPERS
  int hot[3];

  function automatic logic [63:0] new_beat();
    logic [63:0] beat = '0;
    int unsigned alloc;
    int unsigned open = tb_frame[15:0] + ((tb_fcyc >= CUTOFF) ? 3 : 2);
    int roll = $urandom_range(0, 99);
    int delta;
    if (roll < 45) alloc = owner[hot[$urandom_range(0, 2)]];
    else if (roll < 80) alloc = owner[$urandom_range(0, 31)];
    else if (roll < 95) alloc = $urandom_range(0, 1023);
    else alloc = $urandom_range(1024, 4095);
    roll = $urandom_range(0, 99);
    if (roll < 40) delta = $urandom_range(0, 1);
    else if (roll < 85) delta = $urandom_range(0, 15);
    else if (roll < 92) delta = $urandom_range(15, 18);
    else delta = -$urandom_range(1, 3);
    beat[11:0] = 12'(alloc);
    beat[31:16] = 16'(open + delta);
    roll = $urandom_range(0, 99);
    if (roll < 3) beat[48:32] = 0;
    else if (roll < 6) beat[48:32] = 17'($urandom_range(90_000, 131_071));
    else beat[48:32] = 17'($urandom_range(1, 2500));
    if ($urandom_range(0, 99) < 2) begin
      case ($urandom_range(0, 2))
        0: beat[$urandom_range(12, 15)] = 1'b1;
        1: beat[$urandom_range(49, 63)] = 1'b1;
        default: beat[63] = 1'b1;
      endcase
    end
    return beat;
  endfunction

  // RUNS
  // In notice_drop a cutoff starts a run when none is in progress and is kept
  // otherwise, as pk_rpt does. A cutoff while one is kept drops the kept one,
  // with the pulse a cycle later. Each run's planner reads the oldest list
  // once the run has drained, and the run ends only after its last beat.
  string test_name;
  bit drop_mode;
  bit run_on;
  int run_list;
  int run_read_at;
  int run_end_at;
  bit run_reading;
  bit run_read_done;
  bit kept_on;
  int kept_list;
  int last_drop = -1000;
  int last_cut = -1000;
  bit jumped = 1'b0;  // the cutoff of this cycle came with a jump

  task automatic start_run(input int list, input bit hurry);
    run_on = 1'b1;
    run_list = list;
    run_read_at = cycle + (hurry ? $urandom_range(1, 3) : $urandom_range(1, 60));
    run_end_at = run_read_at + $urandom_range(20, 250);
    run_reading = 1'b0;
    run_read_done = 1'b0;
    if (run_read_at - last_drop <= 4) cov_drop_start++;
  endtask

  // MAIN LOOP
  int frames_done = 0;
  int rst_at = -1;
  int ready_at = -1;
  bit quiet;
  logic [54:0] seen;
  logic [54:0] want;
  int seen_list;
  int seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "unit_notice";
    drop_mode = (test_name == "notice_drop");
    void'($urandom(seed));
    for (int s = 0; s < 32; s++) random_slot(s);
    // A second slot for one allocation: the lower-numbered one owns it.
    en[7] = 1'b1;
    en[20] = 1'b1;
    owner[20] = owner[7];
    hot = '{3, 7, 11};
    en[3] = 1'b1;
    en[11] = 1'b1;
    pack_table();
    grant_en = {8{$urandom()}} | {8{$urandom()}};
    model_reset();
    rst_at = 0;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;

    // Time base and frame-start changes of table and enables. A realign jump
    // changes neither, so no read-out sees a change in its own steps.
    jumped <= jump_now;
    if (jump_now) begin
      tb_fcyc <= 17'(CUTOFF);
      tb_frame <= tb_frame + 1;
      frame_end <= FRAME_LEN - 1;
      jump_at <= -1;
    end else if (tb_fcyc == 17'(frame_end)) begin
      tb_fcyc <= '0;
      tb_frame <= tb_frame + 1;
      frames_done <= frames_done + 1;
      frame_end <= ($urandom_range(0, 99) < 8) ? SHORT_END : FRAME_LEN - 1;
      if ($urandom_range(0, 99) < 30) begin
        for (int n = 0; n < 3; n++) random_slot($urandom_range(0, 31));
        pack_table();
      end

      // Counts match once the pipeline has drained in the quiet tail.
      if (!rst && (cycle - last_drop > DROP_SETTLE)) begin
        if (obs_accepted != exp_accepted)
          fail($sformatf("accepted %0d, expected %0d", obs_accepted, exp_accepted));
        for (int b = 0; b < 7; b++)
        if (obs_miss[b] != exp_miss[b])
          fail($sformatf("miss cause %0d counted %0d, expected %0d", b, obs_miss[b], exp_miss[b]));
      end
    end else begin
      tb_fcyc <= tb_fcyc + 1;
    end
    if (jump_at >= 0 && cycle + 1 > jump_at && !jump_now) jump_at <= -1;

    // Reset and the sweep.
    if (rst) begin
      model_reset();
      if (cycle - rst_at >= 3) rst <= 1'b0;
      sys_ready <= 1'b0;
      ready_at <= cycle + SWEEP;
      run_on = 1'b0;
      kept_on = 1'b0;
      cutoff_drop <= 1'b0;
      jump_at <= -1;
    end else begin
      if (cycle == ready_at) sys_ready <= 1'b1;
      if ((frames_done == 50 && tb_fcyc == 17'(CUTOFF + 20)) ||
          (frames_done == 110 && tb_fcyc == 17'(120))) begin
        rst <= 1'b1;
        rst_at <= cycle;
      end
    end

    // Ready as specified.
    if (!rst) begin
      if (!sys_ready && s_ntc_tready) fail("ready before READY");
      if (sys_ready && notice_init_done && s_ntc_tready == (tb_fcyc >= CUTOFF && tb_fcyc < CUTOFF + 32))
        fail("ready outside the read-out rule");
      if (sys_ready && !notice_init_done) fail("sweep longer than the RAM sweep allows");
    end

    // Model events, observed and expected.
    if (!rst) begin
      if (ev_ntc_accepted) obs_accepted++;
      for (int b = 0; b < 7; b++) begin
        if (ev_ntc_miss[b]) begin
          obs_miss[b]++;
          all_miss[b]++;
        end
      end
      if (s_ntc_tvalid && s_ntc_tready) begin
        model_notice(s_ntc_tdata, tb_frame[15:0], tb_fcyc);
        if (cycle == ready_at + 1 && s_ntc_tvalid) cov_rst_ready++;
      end

      // Beats taken by the planner.
      if (pin_valid && pin_ready) begin
        seen = {pin_last, pin_offset, pin_words, pin_alloc, pin_onu, pin_prof};
        if (expect_q.size() == 0) fail($sformatf("unexpected pinned beat %h", seen));
        else begin
          want = expect_q.pop_front();
          seen_list = expect_list.pop_front();
          if (seen !== want) fail($sformatf("pinned beat %h, expected %h", seen, want));
          if (drop_mode && seen_list != run_list)
            fail($sformatf("run of list %0d took a beat of list %0d", run_list, seen_list));
          if (want[54]) begin
            if (list_order.size() != 0) void'(list_order.pop_front());
            run_reading = 1'b0;
            run_read_done = 1'b1;
          end
        end
      end

      // The drop pulse of the last cycle, then the end of a run, then a cutoff.
      if (cutoff_drop) begin
        model_drop();
        last_drop = cycle;
        cov_drops++;
      end
      cutoff_drop <= 1'b0;
      if (drop_mode && run_on && run_read_done && cycle >= run_end_at) begin
        run_on = 1'b0;
        if (kept_on) begin
          kept_on = 1'b0;
          start_run(kept_list, cycle - last_drop <= 2);
        end
      end

      if (tb_cutoff) begin
        // The grant-enable vector changes at the cutoff, as pk_range latches it.
        if (!jumped || !drop_mode) begin
          run_grant_en = {8{$urandom()}} | {8{$urandom()}} | {8{$urandom()}};
          grant_en <= run_grant_en;
        end
        if (cycle - last_cut == 32) cov_abut++;
        last_cut = cycle;
        model_cutoff(tb_frame, notice_init_done);
        if (drop_mode) begin
          if (!run_on) start_run(next_list - 1, 1'b0);
          else if (kept_on) begin
            cutoff_drop <= 1'b1;
            kept_list = next_list - 1;
            // Let the run end at once now and then, so the next one starts
            // while the drop is still on its way.
            if (run_read_done && $urandom_range(0, 99) < 40) run_end_at = cycle + $urandom_range(0, 2);
          end else begin
            kept_on = 1'b1;
            kept_list = next_list - 1;
          end
          // A realign a few cycles to a few runs later.
          if (jump_at < 0 && frames_done < FRAMES - 2 && sys_ready) begin
            case ($urandom_range(0, 9))
              0, 1, 2: jump_at <= cycle + $urandom_range(1, 34);
              3, 4, 5: jump_at <= cycle + $urandom_range(35, 160);
              default: ;
            endcase
          end
        end
      end
      if (ro_list >= 0) model_step();

      // The planner reads from its start.
      if (drop_mode && run_on && !run_read_done && cycle >= run_read_at && !run_reading) begin
        run_reading = 1'b1;
        if (list_order.size() == 0 || list_order[0] != run_list)
          fail($sformatf("run of list %0d starts with list %0d waiting first", run_list,
                         (list_order.size() == 0) ? -1 : list_order[0]));
      end
    end

    // Notice stimulus: a beat waits for ready, and the tail of each frame is quiet.
    quiet = (int'(tb_fcyc) >= frame_end - QUIET) || (frames_done >= FRAMES);
    if (s_ntc_tvalid && !s_ntc_tready) begin
      s_ntc_tvalid <= 1'b1;
    end else if (!quiet && $urandom_range(0, 99) < 92) begin
      s_ntc_tvalid <= 1'b1;
      s_ntc_tdata  <= new_beat();
    end else begin
      s_ntc_tvalid <= 1'b0;
    end
    if (drop_mode) pin_ready <= run_reading && ($urandom_range(0, 99) < 70);
    else pin_ready <= ($urandom_range(0, 99) < 70);

    // End of test.
    if (frames_done == FRAMES + 1) begin
      // Only the lists of the run in progress and of the kept cutoff may wait.
      foreach (list_order[i]) begin
        if (!(drop_mode && ((run_on && list_order[i] == run_list) ||
                            (kept_on && list_order[i] == kept_list))))
          fail($sformatf("list %0d never taken", list_order[i]));
      end
      $display("coverage: gap1 %0d gap2 %0d saturated %0d edge15 %0d edge16 %0d last_cycle %0d",
               cov_gap1, cov_gap2, cov_saturated, cov_edge15, cov_edge16, cov_last_cycle);
      $display("coverage: granted %0d readout_reassigned %0d readout_expired %0d first_ready %0d",
               cov_granted, cov_ro_reassigned, cov_ro_expired, cov_rst_ready);
      $display("coverage: drops %0d with_grants %0d behind_a_list %0d run_start_in_drop %0d",
               cov_drops, cov_drop_grants, cov_drop_behind, cov_drop_start);
      $display("coverage: cut_short %0d abutting %0d", cov_cut_short, cov_abut);
      if (cov_gap1 == 0 || cov_gap2 == 0 || cov_saturated == 0 || cov_edge15 == 0 ||
          cov_edge16 == 0 || cov_last_cycle == 0 || cov_granted == 0 || cov_ro_reassigned == 0 ||
          cov_ro_expired == 0 || cov_rst_ready == 0)
        fail("a named case was never reached");
      if (drop_mode && (cov_drops == 0 || cov_drop_grants == 0 || cov_drop_behind == 0 ||
                        cov_drop_start == 0 || cov_cut_short == 0 || cov_abut == 0))
        fail("a drop case was never reached");
      for (int b = 0; b < 7; b++) if (all_miss[b] == 0) fail($sformatf("miss cause %0d never seen", b));
      if (errors == 0) $display("PASS %s", test_name);
      else $display("FAIL %s: %0d errors", test_name, errors);
      $finish;
    end
    if (cycle > WATCHDOG) begin
      $display("FAIL %s: watchdog", test_name);
      $finish;
    end
  end

endmodule
