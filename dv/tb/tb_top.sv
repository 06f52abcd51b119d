`timescale 1ps / 1ps
`include "pk_defs.vh"
// The notice source comes in here, so the build scripts keep their list of testbench files.
`include "pk_ntc_src.sv"

module tb_top;
  import pk_tb_pkg::*;

  parameter int NOTICE_EN = 1;
  parameter int STAT_EN = 1;
  parameter int ROGUE_EN = 1;

  // CLOCKS AND RESETS
  logic clk = 1'b0;
  logic aclk = 1'b0;
  logic rst = 1'b1;
  logic aresetn = 1'b0;

  always begin
    #(CLK_HALF_LO) clk = 1'b1;
    #(CLK_HALF_HI) clk = 1'b0;
  end

  // A test moves the edges of aclk against clk by stretching one low phase by aclk_shift.
  int aclk_shift = 0;  // ps, taken once

  always begin
    #(ACLK_HALF + aclk_shift) aclk = 1'b1;
    aclk_shift = 0;
    #(ACLK_HALF) aclk = 1'b0;
  end

  // DUT PORTS
  logic [11:0] s_axil_awaddr;
  logic s_axil_awvalid;
  logic s_axil_awready;
  logic [31:0] s_axil_wdata;
  logic [3:0] s_axil_wstrb;
  logic s_axil_wvalid;
  logic s_axil_wready;
  logic [1:0] s_axil_bresp;
  logic s_axil_bvalid;
  logic s_axil_bready;
  logic [11:0] s_axil_araddr;
  logic s_axil_arvalid;
  logic s_axil_arready;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic s_axil_rvalid;
  logic s_axil_rready;
  logic irq;
  logic s_rpt_tvalid;
  logic s_rpt_tready;
  logic [63:0] s_rpt_tdata;
  logic s_ntc_tvalid;
  logic s_ntc_tready;
  logic [63:0] s_ntc_tdata;
  logic m_map_tvalid;
  logic m_map_tready;
  logic [63:0] m_map_tdata;
  logic m_map_tlast;
  logic frame_strobe = 1'b0;
  logic frame_strobe_lane = 1'b0;
  logic phy_meas_valid;
  logic [16:0] phy_meas_word;
  logic [4:0] phy_meas_bit;
  logic phy_meas_lane;
  logic [1:0] phy_energy;
  logic brx_reset;
  logic brx_reset_lane;
  logic [1:0] brx_profile;
  logic brx_lock_open;
  logic brx_lock_open_lane;
  logic brx_lock_close;
  logic brx_lock_close_lane;

  // The netlist is the full build and has no parameters.
`ifdef PK_GATE
  pk_top dut (
`else
  pk_top #(
      .NOTICE_EN(NOTICE_EN),
      .STAT_EN  (STAT_EN),
      .ROGUE_EN (ROGUE_EN)
  ) dut (
`endif
      .clk(clk),
      .rst(rst),
      .s_axil_aclk(aclk),
      .s_axil_aresetn(aresetn),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .irq(irq),
      .s_rpt_tvalid(s_rpt_tvalid),
      .s_rpt_tready(s_rpt_tready),
      .s_rpt_tdata(s_rpt_tdata),
      .s_ntc_tvalid(s_ntc_tvalid),
      .s_ntc_tready(s_ntc_tready),
      .s_ntc_tdata(s_ntc_tdata),
      .m_map_tvalid(m_map_tvalid),
      .m_map_tready(m_map_tready),
      .m_map_tdata(m_map_tdata),
      .m_map_tlast(m_map_tlast),
      .frame_strobe(frame_strobe),
      .frame_strobe_lane(frame_strobe_lane),
      .phy_meas_valid(phy_meas_valid),
      .phy_meas_word(phy_meas_word),
      .phy_meas_bit(phy_meas_bit),
      .phy_meas_lane(phy_meas_lane),
      .phy_energy(phy_energy),
      .brx_reset(brx_reset),
      .brx_reset_lane(brx_reset_lane),
      .brx_profile(brx_profile),
      .brx_lock_open(brx_lock_open),
      .brx_lock_open_lane(brx_lock_open_lane),
      .brx_lock_close(brx_lock_close),
      .brx_lock_close_lane(brx_lock_close_lane)
  );

  // BUS-FUNCTIONAL MODELS
  pk_axil_bfm axil (
      .aclk(aclk),
      .aresetn(aresetn),
      .awaddr(s_axil_awaddr),
      .awvalid(s_axil_awvalid),
      .awready(s_axil_awready),
      .wdata(s_axil_wdata),
      .wstrb(s_axil_wstrb),
      .wvalid(s_axil_wvalid),
      .wready(s_axil_wready),
      .bresp(s_axil_bresp),
      .bvalid(s_axil_bvalid),
      .bready(s_axil_bready),
      .araddr(s_axil_araddr),
      .arvalid(s_axil_arvalid),
      .arready(s_axil_arready),
      .rdata(s_axil_rdata),
      .rresp(s_axil_rresp),
      .rvalid(s_axil_rvalid),
      .rready(s_axil_rready)
  );

  pk_stream_src rpt (
      .clk(clk),
      .tvalid(s_rpt_tvalid),
      .tready(s_rpt_tready),
      .tdata(s_rpt_tdata)
  );

  pk_ntc_src ntc (
      .clk(clk),
      .tvalid(s_ntc_tvalid),
      .tready(s_ntc_tready),
      .tdata(s_ntc_tdata)
  );

  pk_framer_sink sink (
      .clk(clk),
      .tvalid(m_map_tvalid),
      .tready(m_map_tready),
      .tdata(m_map_tdata),
      .tlast(m_map_tlast)
  );

  pk_onu_pop pop (.clk(clk));

  pk_brx_model brx (
      .clk(clk),
      .brx_reset(brx_reset),
      .brx_reset_lane(brx_reset_lane),
      .brx_profile(brx_profile),
      .brx_lock_open(brx_lock_open),
      .brx_lock_open_lane(brx_lock_open_lane),
      .brx_lock_close(brx_lock_close),
      .brx_lock_close_lane(brx_lock_close_lane),
      .phy_meas_valid(phy_meas_valid),
      .phy_meas_word(phy_meas_word),
      .phy_meas_bit(phy_meas_bit),
      .phy_meas_lane(phy_meas_lane),
      .phy_energy(phy_energy)
  );

  // SCOREBOARD
  pk_sb sb (
      .clk(clk),
      .rst(rst),
      .frame_strobe(frame_strobe),
      .frame_strobe_lane(frame_strobe_lane),
      .s_rpt_tvalid(s_rpt_tvalid),
      .s_rpt_tready(s_rpt_tready),
      .s_rpt_tdata(s_rpt_tdata),
      .s_ntc_tvalid(s_ntc_tvalid),
      .s_ntc_tready(s_ntc_tready),
      .s_ntc_tdata(s_ntc_tdata),
      .m_map_tvalid(m_map_tvalid),
      .m_map_tready(m_map_tready),
      .m_map_tdata(m_map_tdata),
      .m_map_tlast(m_map_tlast),
      .brx_reset(brx_reset),
      .brx_reset_lane(brx_reset_lane),
      .brx_profile(brx_profile),
      .brx_lock_open(brx_lock_open),
      .brx_lock_open_lane(brx_lock_open_lane),
      .brx_lock_close(brx_lock_close),
      .brx_lock_close_lane(brx_lock_close_lane),
      .phy_meas_valid(phy_meas_valid),
      .phy_meas_word(phy_meas_word),
      .phy_meas_bit(phy_meas_bit),
      .phy_energy(phy_energy),
      .s_axil_aclk(aclk),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready)
  );

  // RESULT AND WATCHDOG
  string test_name;
  int unsigned seed = 1;
  longint watchdog = 2_000_000;
  int err_count = 0;
  string first_err = "";
  longint cycle = 0;

  function automatic void fail(string msg);
    if (err_count == 0) first_err = msg;
    err_count++;
    if (err_count <= 40) $display("[cycle %0d frame %0d.%0d] ERROR %s", cycle, tb_frame, tb_fcycle, msg);
    $fflush;
  endfunction

  function automatic void note(string msg);
    $display("[cycle %0d frame %0d.%0d] %s", cycle, tb_frame, tb_fcycle, msg);
    $fflush;
  endfunction

  bit sb_checked = 1'b0;

  task automatic finish_test();
    int sb_errors;
    repeat (4) @(posedge clk);
    $display("invariants: %0d arrivals, %0d assured floors, %0d maps checked", dut.inv_chk.arrivals_checked,
             dut.inv_chk.assured_checked, sink.maps_seen);
    if (!sb_checked) begin
      sb_checked = 1'b1;
      sb_errors = sb.final_check();
      if (sb_errors != 0) fail($sformatf("scoreboard found %0d mismatches against the reference model", sb_errors));
    end
    if (err_count == 0) begin
      $display("PASS %s", test_name);
      $finish;
    end else begin
      $display("errors: %0d", err_count);
      $display("FAIL %s: %s", test_name, first_err);
      $fatal(1, "test failed");
    end
  endtask

  // Ends the test at once when the register port is dead, since nothing after can be checked.
  // The caller stops here and one process ends the test. Verilator inlines every task into
  // its callers, and a copy of finish_test behind each register access made 40% of the
  // generated code.
  bit abort_req = 1'b0;

  task automatic abort_test(string msg);
    fail(msg);
    abort_req = 1'b1;
    forever @(posedge clk);
  endtask

  initial begin
    wait (abort_req);
    finish_test();
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= watchdog) begin
      $display("FAIL %s: watchdog expired at cycle %0d (frame %0d)", test_name, cycle, tb_frame);
      $fatal(1, "watchdog");
    end
  end

  // TIME BASE
  // tb_frame and tb_fcycle hold the frame and frame cycle of the current edge, in the
  // numbering of the design: the first strobe after alignment is frame 1.
  bit tb_running = 1'b0;
  bit strobe_en = 1'b1;
  longint tb_origin = 0;
  int tb_origin_frame = 1;  // frame whose word 0 lies at tb_origin, in phase A
  int tb_frame = 0;
  int tb_fcycle = 0;
  longint tb_next_start = 0;
  bit frame_start_now = 1'b0;

  function automatic longint frame_start(int f);
    longint words = longint'(FRAME_WORDS) * (f - tb_origin_frame);
    return tb_origin + (2 * words) / 3;
  endfunction

  function automatic bit frame_lane(int f);
    longint words = longint'(FRAME_WORDS) * (f - tb_origin_frame);
    return (words % 3) == 1;
  endfunction

  // Continuous word index counted from word 0 of frame tb_origin_frame.
  function automatic longint word_index(int f, int w);
    return longint'(FRAME_WORDS) * (f - tb_origin_frame) + w;
  endfunction

  function automatic longint word_cycle(longint index);
    return tb_origin + (2 * index) / 3;
  endfunction

  function automatic bit word_lane(longint index);
    return (index % 3) == 1;
  endfunction

  function automatic longint cycle_word(longint c, bit lane);
    longint d = c - tb_origin;
    if (d % 2 == 0) return (3 * d) / 2 + lane;
    return (3 * d + 1) / 2;
  endfunction

  function automatic longint frame_cycle_abs(int f, int fc);
    return frame_start(f) + fc;
  endfunction

  always @(posedge clk) begin
    frame_start_now <= 1'b0;
    frame_strobe <= 1'b0;
    frame_strobe_lane <= 1'b0;
    tb_fcycle <= tb_fcycle + 1;
    if (tb_running && cycle + 1 == tb_next_start) begin
      tb_frame <= tb_frame + 1;
      tb_fcycle <= 0;
      frame_start_now <= 1'b1;
      frame_strobe <= strobe_en;
      frame_strobe_lane <= frame_lane(tb_frame + 1);
      tb_next_start <= frame_start(tb_frame + 2);
    end
  end

  // Aligns frame 1 on a phase A cycle a few cycles ahead.
  task automatic timebase_start(int lead = 8);
    @(posedge clk);
    tb_origin = cycle + lead;
    tb_origin_frame = 1;
    tb_frame = 0;
    tb_next_start = tb_origin;
    tb_running = 1'b1;
    wait_frame(1);
  endtask

  // Follows the free run that starts with word 0 of frame 0 in the first cycle after rst,
  // without strobes. Called after the reset, it takes that cycle from the scoreboard.
  task automatic timebase_free();
    @(negedge clk);
    tb_origin = sb.frame_cycle0;
    tb_origin_frame = 0;
    tb_frame = 0;
    tb_fcycle = int'(cycle - tb_origin);
    tb_next_start = frame_start(1);
    strobe_en = 1'b0;
    tb_running = 1'b1;
  endtask

  task automatic wait_frame(int f);
    while (tb_frame < f) @(posedge clk);
  endtask

  task automatic wait_frame_cycle(int f, int fc);
    while (tb_frame < f || (tb_frame == f && tb_fcycle < fc)) @(posedge clk);
  endtask

  task automatic wait_cycles(longint n);
    repeat (n) @(posedge clk);
  endtask

  // Quiet words of map t as planned by the reference model, for the capacity invariant.
  function automatic int quiet_of(int t);
    return quiet_words + sb.model.ref_quiet_words(t);
  endfunction

  // CONFIGURATION MIRROR
  // The shadow bank as written, and the active banks by the first run that uses them.
  localparam int EPOCHS = 16;
  profile_t sh_prof[4];
  sla_t sh_sla[1024];
  onu_t sh_onu[256];
  int sh_cutoff;
  int sh_deadline;
  int sh_poll;
  int sh_stale;
  int sh_qw;
  int sh_teq;
  int sh_txlat;
  int sh_eqdmax;
  int sh_resp;
  int sh_spread;

  int ep_count;
  int ep_first_run[EPOCHS];
  profile_t ep_prof[EPOCHS][4];
  int unsigned ep_fixed[EPOCHS][1024];
  int unsigned ep_assured[EPOCHS][1024];
  int unsigned ep_maxr[EPOCHS][1024];
  int unsigned ep_weight[EPOCHS][1024];
  bit ep_en[EPOCHS][1024];
  int ep_cutoff[EPOCHS];
  int ep_deadline[EPOCHS];
  int ep_abort_lead[EPOCHS];
  int ep_eqdmax[EPOCHS];
  int ep_resp[EPOCHS];
  int ep_spread[EPOCHS];
  int ep_qw[EPOCHS];
  int quiet_words = 0;

  function automatic void mirror_reset();
    for (int p = 0; p < 4; p++) sh_prof[p] = prof_make(32, 64, 32, 80, 8, 40);
    for (int a = 0; a < 1024; a++) sh_sla[a] = '{0, 0, 0, 0, 0, 1'b0};
    for (int o = 0; o < 256; o++) sh_onu[o] = '{0, 0, 0, 0, 0};
    sh_cutoff = 50000;
    sh_deadline = 60000;
    sh_poll = 32'h0008_1008;
    sh_stale = 64;
    sh_qw = 0;
    sh_teq = 10000;
    sh_txlat = 2000;
    sh_eqdmax = 1600000;
    sh_resp = 0;
    sh_spread = 0;
    ep_count = 0;
    epoch_push(0);
  endfunction

  function automatic void epoch_push(int first_run);
    int e = ep_count < EPOCHS ? ep_count : EPOCHS - 1;
    ep_first_run[e] = first_run;
    for (int p = 0; p < 4; p++) ep_prof[e][p] = sh_prof[p];
    for (int a = 0; a < 1024; a++) begin
      ep_fixed[e][a] = sh_sla[a].fixed;
      ep_assured[e][a] = sh_sla[a].assured;
      ep_maxr[e][a] = sh_sla[a].maxr;
      ep_weight[e][a] = sh_sla[a].weight;
      ep_en[e][a] = sh_sla[a].en && sh_onu[sh_sla[a].onu].mode != MODE_OFF;
    end
    ep_cutoff[e] = sh_cutoff;
    ep_deadline[e] = sh_deadline;
    ep_abort_lead[e] = sh_teq + sh_txlat;
    ep_eqdmax[e] = sh_eqdmax;
    ep_resp[e] = sh_resp;
    ep_spread[e] = sh_spread;
    ep_qw[e] = sh_qw;
    if (ep_count < EPOCHS) ep_count++;
  endfunction

  // Epoch used by the run at the cutoff of frame n, which plans frame n + 2.
  function automatic int epoch_of_run(int n);
    int e = 0;
    for (int i = 0; i < ep_count; i++) if (ep_first_run[i] <= n) e = i;
    return e;
  endfunction

  function automatic int epoch_of_map(int t);
    return epoch_of_run(t - 2);
  endfunction

  // SWAP HOLD
  // No cutoff is taken in the 2,048 cycles from a swap frame's start, and a frame that a
  // realign enters before they end waits for them too. The hold is taken from the swap epoch
  // as it stands when the frame starts. tb_frame steps at every strobe, so a realign within a
  // cycle of word 0, which leaves the design's frame number as it was, is not followed here.
  longint hold_end = 0;  // first cycle after the hold

  always @(posedge clk)
    if (frame_start_now && epoch_of_run(tb_frame) > 0 &&
        ep_first_run[epoch_of_run(tb_frame)] == tb_frame)
      hold_end = cycle + pk_ref_pkg::REF_SWAP_HOLD;

  function automatic int cutoff_now();
    int e = epoch_of_run(tb_frame);
    longint hold = (e > 0 && ep_first_run[e] == tb_frame) ? pk_ref_pkg::REF_SWAP_HOLD :
        hold_end - (cycle - tb_fcycle);
    return (hold > ep_cutoff[e]) ? int'(hold) : ep_cutoff[e];
  endfunction

  // REPORT ACCEPTANCE
  longint rpt_accepted = 0;

  function automatic void report_accepted(bit [63:0] beat);
    int run = (tb_fcycle < cutoff_now()) ? tb_frame : tb_frame + 1;
    rpt_accepted++;
    pop.report_seen(beat, run);
  endfunction

  // MAP DELIVERY
  function automatic void map_done(int slot);
    if (!sink.map_aborted[slot]) begin
      pop.map_delivered(slot);
      brx.map_delivered(slot);
    end
    notice_map_done(slot);
    stats_map(slot);
  endfunction

  // GRANT STATISTICS
  bit stats_on = 1'b0;
  int stats_first = 0;
  int stats_last = 0;
  int stats_frames = 0;
  longint stats_payload = 0;
  longint stats_alloc[1024];
  int stats_grants[1024];
  int stats_records_max = 0;
  int last_grant_frame[1024];
  int max_grant_gap[1024];
  int map_grant[1024];

  // Grants of two watched allocations, by map frame.
  int watch_alloc[2] = '{-1, -1};
  int watch_grant[int];

  function automatic void watch_clear(int first, int second);
    watch_alloc[0] = first;
    watch_alloc[1] = second;
    watch_grant.delete();
  endfunction

  function automatic int watch_get(int i, int t);
    return watch_grant.exists(2 * t + i) ? watch_grant[2*t+i] : -1;
  endfunction

  function automatic void stats_clear(int first, int last);
    stats_on = 1'b1;
    stats_first = first;
    stats_last = last;
    stats_frames = 0;
    stats_payload = 0;
    stats_records_max = 0;
    for (int a = 0; a < 1024; a++) begin
      stats_alloc[a] = 0;
      stats_grants[a] = 0;
      last_grant_frame[a] = first - 1;
      max_grant_gap[a] = 0;
    end
  endfunction

  function automatic void stats_map(int slot);
    int t = sink.map_frame[slot];
    for (int a = 0; a < 1024; a++) map_grant[a] = 0;
    for (int g = 0; g < sink.map_ngrant[slot]; g++)
      map_grant[sink.grant_alloc[slot][g]] += sink.grant_len[slot][g];
    for (int i = 0; i < 2; i++)
      if (watch_alloc[i] >= 0 && !sink.map_aborted[slot]) watch_grant[2*t+i] = map_grant[watch_alloc[i]];
    if (!stats_on || t < stats_first || t > stats_last || sink.map_aborted[slot]) return;
    stats_frames++;
    if (sink.map_ngrant[slot] > stats_records_max) stats_records_max = sink.map_ngrant[slot];
    for (int g = 0; g < sink.map_ngrant[slot]; g++) begin
      int a = sink.grant_alloc[slot][g];
      stats_alloc[a] += sink.grant_len[slot][g];
      stats_grants[a]++;
      stats_payload += sink.grant_len[slot][g];
      if (t - last_grant_frame[a] > max_grant_gap[a]) max_grant_gap[a] = t - last_grant_frame[a];
      last_grant_frame[a] = t;
    end
  endfunction

  // REGISTER ACCESS
  // A write and a read each run in a process of their own, which also checks the response,
  // so a call site holds only the handshake with it. Verilator inlines a task at every call,
  // and the whole access at each of over a thousand call sites made much of the build.
  bit reg_wr_busy = 1'b0;
  bit reg_wr_go = 1'b0;
  bit reg_wr_check;
  bit [11:0] reg_wr_addr;
  bit [31:0] reg_wr_data;
  bit [1:0] reg_wr_expect;
  bit reg_rd_busy = 1'b0;
  bit reg_rd_go = 1'b0;
  bit [11:0] reg_rd_addr;
  bit [31:0] reg_rd_data;
  bit [1:0] reg_rd_expect;

  initial
    forever begin
      bit [1:0] resp;
      bit ok;
      wait (reg_wr_go);
      axil.write(reg_wr_addr, reg_wr_data, 4'hF, resp, ok);
      if (!ok) abort_test($sformatf("AXI write 0x%03h got no response", reg_wr_addr));
      else if (reg_wr_check && resp != reg_wr_expect)
        fail($sformatf("AXI write 0x%03h = 0x%08h answered %0d, expected %0d", reg_wr_addr, reg_wr_data,
                       resp, reg_wr_expect));
      reg_wr_go = 1'b0;
    end

  initial
    forever begin
      bit [1:0] resp;
      bit ok;
      wait (reg_rd_go);
      axil.read(reg_rd_addr, reg_rd_data, resp, ok);
      if (!ok) abort_test($sformatf("AXI read 0x%03h got no response", reg_rd_addr));
      else if (resp != reg_rd_expect)
        fail($sformatf("AXI read 0x%03h answered %0d, expected %0d", reg_rd_addr, resp, reg_rd_expect));
      reg_rd_go = 1'b0;
    end

  // Without the check, any response is taken.
  task automatic reg_write(bit [11:0] addr, bit [31:0] data, bit [1:0] expect_resp = RESP_OKAY,
                           bit check = 1'b1);
    while (reg_wr_busy) @(posedge aclk);
    reg_wr_busy = 1'b1;
    reg_wr_addr = addr;
    reg_wr_data = data;
    reg_wr_expect = expect_resp;
    reg_wr_check = check;
    reg_wr_go = 1'b1;
    wait (!reg_wr_go);
    reg_wr_busy = 1'b0;
  endtask

  task automatic reg_read(bit [11:0] addr, output bit [31:0] data, input bit [1:0] expect_resp = RESP_OKAY);
    while (reg_rd_busy) @(posedge aclk);
    reg_rd_busy = 1'b1;
    reg_rd_addr = addr;
    reg_rd_expect = expect_resp;
    reg_rd_go = 1'b1;
    wait (!reg_rd_go);
    data = reg_rd_data;
    reg_rd_busy = 1'b0;
  endtask

  task automatic reg_expect(bit [11:0] addr, bit [31:0] expected, bit [31:0] mask = 32'hFFFF_FFFF,
                            string what = "");
    bit [31:0] value;
    reg_read(addr, value);
    if ((value & mask) !== (expected & mask))
      fail($sformatf("%s register 0x%03h reads 0x%08h, expected 0x%08h (mask 0x%08h)", what, addr,
                     value, expected, mask));
  endtask

  task automatic counter_read(int index, output bit [31:0] value);
    reg_read(REG_CNT_BASE + 12'(4 * index), value);
  endtask

  task automatic counter_expect(int index, bit [31:0] expected, string name);
    bit [31:0] value;
    counter_read(index, value);
    if (value != expected) fail($sformatf("counter %s reads %0d, expected %0d", name, value, expected));
  endtask

  task automatic counters_clear();
    for (int i = 0; i < 16; i++) reg_write(REG_CNT_BASE + 12'(4 * i), 32'h0);
  endtask

  task automatic flags_read(output bit [31:0] value);
    reg_read(REG_FLAGS, value);
  endtask

  // TABLE WINDOW
  task automatic table_write(int table_id, int index, bit [127:0] entry, int words = 4,
                             bit [1:0] expect_resp = RESP_OKAY);
    for (int i = 0; i < words; i++) reg_write(REG_TBL_DATA0 + 12'(4 * i), entry[32*i+:32]);
    reg_write(REG_TBL_CMD, {1'b1, 12'h0, 3'(table_id), 6'h0, 10'(index)}, expect_resp);
  endtask

  task automatic table_read(int table_id, int index, output bit [127:0] entry);
    bit [31:0] word;
    reg_write(REG_TBL_CMD, {1'b0, 12'h0, 3'(table_id), 6'h0, 10'(index)});
    for (int i = 0; i < 4; i++) begin
      reg_read(REG_TBL_DATA0 + 12'(4 * i), word);
      entry[32*i+:32] = word;
    end
  endtask

  task automatic sla_write(int a, sla_t s);
    table_write(TBL_SLA, a, sla_pack(s), 4);
    sh_sla[a] = s;
  endtask

  task automatic onu_write(int o, onu_t e);
    table_write(TBL_ONU, o, {64'h0, onu_pack(e)}, 2);
    sh_onu[o] = e;
  endtask

  task automatic profile_write(int p, profile_t pr);
    reg_write(REG_PROF_BASE + 12'(8 * p), prof_word_a(pr));
    reg_write(REG_PROF_BASE + 12'(8 * p + 4), prof_word_b(pr));
    sh_prof[p] = pr;
  endtask

  task automatic global_write(bit [11:0] addr, int value);
    reg_write(addr, value);
    case (addr)
      REG_CUTOFF: sh_cutoff = value;
      REG_DEADLINE: sh_deadline = value;
      REG_POLL: sh_poll = value;
      REG_STALE: sh_stale = value;
      REG_QW_ALLOW: sh_qw = value;
      REG_T_EQ: sh_teq = value;
      REG_TX_LATENCY: sh_txlat = value;
      REG_EQD_MAX: sh_eqdmax = value;
      REG_RESP_TIME: sh_resp = value;
      REG_DISC_SPREAD: sh_spread = value;
      default: ;
    endcase
  endtask

  // RESET
  task automatic wait_ready(longint limit = 20000);
    bit [31:0] status;
    longint start = cycle;
    do begin
      reg_read(REG_STATUS, status);
      if (cycle - start > limit) begin
        fail($sformatf("STATUS.READY not set %0d cycles after reset", cycle - start));
        return;
      end
    end while (!status[1] && err_count == 0);
  endtask

  task automatic dut_reset(int cycles = 16);
    rst = 1'b1;
    aresetn = 1'b0;
    sink.clear();
    brx.clear();
    pop.clear();
    rpt.clear();
    ntc.clear();
    pins_clear();
    tb_running = 1'b0;
    tb_frame = 0;
    repeat (cycles) @(posedge clk);
    @(posedge aclk);
    aresetn <= 1'b1;
    @(posedge clk);
    rst <= 1'b0;
    mirror_reset();
  endtask

  // Resets and aligns the time base, then leaves the block ready for configuration.
  task automatic start_up();
    dut_reset();
    wait_ready();
    timebase_start();
  endtask

  // COMMIT
  bit [31:0] bank_now = 0;

  function automatic int next_superframe();
    return ((tb_frame / 8) + 1) * 8;
  endfunction

  int commit_sf;
  bit [31:0] commit_status;

  // Starts a commit far enough ahead of a superframe start that the swap frame is known.
  task automatic commit_start();
    if (frame_start(next_superframe()) - cycle < 30000) wait_frame_cycle(next_superframe(), 200);
    commit_sf = next_superframe();
    reg_write(REG_FLAGS, (1 << FL_SWAPPED) | (1 << FL_REFUSED) | (1 << FL_SHADOW_WR));
    reg_read(REG_STATUS, commit_status);
    reg_write(REG_CTRL, 32'h1);
  endtask

  task automatic commit_finish(bit expect_ok = 1'b1, int expect_reason = 0, int expect_index = -1,
                               bit check_swapped = 1'b1);
    bit [31:0] value;
    longint limit;
    int sf = commit_sf;

    if (!expect_ok) begin
      limit = cycle + 200000;
      do begin
        wait_cycles(500);
        reg_read(REG_CTRL, value);
      end while (value[0] && cycle < limit);
      if (value[0]) fail("refused commit still pending after 200,000 cycles");
      flags_read(value);
      if (!value[FL_REFUSED]) fail($sformatf("commit expected refused (reason %0d), REFUSED flag clear", expect_reason));
      if (value[FL_SWAPPED]) fail("refused commit set SWAPPED");
      reg_read(REG_REFUSE, value);
      if (value[3:0] != expect_reason)
        fail($sformatf("REFUSE.REASON %0d, expected %0d", value[3:0], expect_reason));
      if (expect_index >= 0 && value[27:16] != expect_index)
        fail($sformatf("REFUSE.INDEX %0d, expected %0d", value[27:16], expect_index));
      reg_read(REG_STATUS, value);
      if (value[3] != commit_status[3]) fail("refused commit changed STATUS.BANK");
      return;
    end

    // The check must pass and the swap must wait for frame sf.
    wait_frame_cycle(sf - 1, 60000);
    flags_read(value);
    if (value[FL_REFUSED]) begin
      reg_read(REG_REFUSE, value);
      fail($sformatf("commit refused, reason %0d index %0d", value[3:0], value[27:16]));
      return;
    end
    if (value[FL_SWAPPED] && check_swapped) fail($sformatf("SWAPPED set before superframe start %0d", sf));
    reg_read(REG_CTRL, value);
    if (!value[0]) fail($sformatf("CTRL.COMMIT reads 0 before superframe start %0d", sf));
    epoch_push(sf);

    wait_frame_cycle(sf, 100);
    limit = cycle + 100000;
    do begin
      wait_cycles(300);
      reg_read(REG_CTRL, value);
    end while (value[0] && cycle < limit);
    if (value[0]) fail("CTRL.COMMIT still 1 100,000 cycles after the swap");
    if (check_swapped) begin
      flags_read(value);
      if (!value[FL_SWAPPED]) fail($sformatf("SWAPPED not set after superframe start %0d", sf));
    end
    reg_read(REG_STATUS, value);
    if (value[3] == commit_status[3]) fail("STATUS.BANK unchanged after the swap");
  endtask

  task automatic commit(bit expect_ok = 1'b1, int expect_reason = 0, int expect_index = -1,
                        output int swap_frame);
    commit_start();
    swap_frame = commit_sf;
    commit_finish(expect_ok, expect_reason, expect_index);
  endtask

  task automatic commit_ok();
    int sf;
    commit(1'b1, 0, -1, sf);
  endtask

  // POPULATION SET-UP
  // Writes ONUs first..first+count-1 in preset mode with the given profile and allocations.
  task automatic onus_preset(int first, int count, int allocs, int profile, int first_alloc = -1);
    for (int o = first; o < first + count; o++) begin
      onu_t e;
      e.preset = pop.eqd_req[o];
      e.mode = MODE_PRESET;
      e.prof = profile;
      e.first = (first_alloc < 0) ? o * allocs : first_alloc + (o - first) * allocs;
      e.count = allocs;
      onu_write(o, e);
    end
  endtask

  task automatic sla_set(int a, int fixed, int assured, int maxr, int weight, int onu);
    sla_t s;
    s.fixed = fixed;
    s.assured = assured;
    s.maxr = maxr;
    s.weight = weight;
    s.onu = onu;
    s.en = 1'b1;
    sla_write(a, s);
  endtask

  // A population of saturated or idle ONUs on profile 0, committed and in service.
  task automatic population(int onus, int allocs, int assured_words, int weight, bit sat,
                            output int ready_frame);
    int sf;
    pop.place_onus(sh_teq);
    onus_preset(0, onus, allocs, 0);
    for (int a = 0; a < onus * allocs; a++) begin
      sla_set(a, 0, 64 * assured_words, 100000, weight, a / allocs);
      if (sat) pop.saturate(a);
    end
    commit(1'b1, 0, -1, sf);
    ready_frame = service_frame(sf, onus);
  endtask

  // Frames until every ONU of a fresh commit is in service, eight updates a map.
  function automatic int service_frame(int swap_frame, int onus);
    return swap_frame + (onus + 7) / 8 + 4;
  endfunction

  // REGISTER AND STATISTICS CHECKS
`include "tb_regs.sv"

  // NOTICES
`include "pk_ntc_tasks.svh"

  // STATISTICS CELLS
  // Writes one entry of the counter RAM behind the design's back, for counts that traffic
  // would take years to reach. The 1,024 x 96 table sits in 128 x 64 register files, eight
  // rows of two, with granted words in bits 47:0 and received words in bits 95:48. The min
  // build has no table, and a call there fails the test.
  int stat_cell_index = -1;
  bit [127:0] stat_cell_entry;

`ifndef PK_GATE
  generate
    if (STAT_EN != 0) begin : g_stat_cells
      for (genvar r = 0; r < 8; r++) begin : g_row
        always @(negedge clk) begin
          if (stat_cell_index >= 0 && stat_cell_index / 128 == r) begin
            dut.g_stat.u_stat.u_rmw.u_ram.g_tile.g_row[r].g_col[0].u_tile.g_128x64.u_macro.mem_reg[stat_cell_index % 128] = stat_cell_entry[63:0];
            dut.g_stat.u_stat.u_rmw.u_ram.g_tile.g_row[r].g_col[1].u_tile.g_128x64.u_macro.mem_reg[stat_cell_index % 128] = stat_cell_entry[127:64];
            // the forward check keeps its own copy of every entry the pipeline wrote
            dut.g_stat.u_stat.u_rmw.u_pk_rmw_chk.shadow[stat_cell_index] = stat_cell_entry[95:0];
          end
        end
      end
    end
  endgenerate
`endif

  task automatic stat_cell_write(int a, longint unsigned granted, longint unsigned received);
`ifdef PK_GATE
    fail("the netlist has no statistics table to preload");
`endif
    if (STAT_EN == 0) begin
      fail($sformatf("no statistics table to preload allocation %0d in this build", a));
      return;
    end
    stat_cell_entry = {32'd0, received[47:0], granted[47:0]};
    stat_cell_index = a;
    @(posedge clk);
    @(posedge clk);
    stat_cell_index = -1;
  endtask
  // RANGING AND MONITOR
  // Globals of the window geometry, written to the shadow bank.
  task automatic window_config(int eqd_max, int resp, int qw, int spread, int retry);
    global_write(REG_EQD_MAX, eqd_max);
    global_write(REG_RESP_TIME, resp);
    global_write(REG_QW_ALLOW, qw);
    global_write(REG_DISC_SPREAD, spread);
    reg_write(REG_RANGE_RETRY, retry);
  endtask

  // ONUs first..first+count-1 enabled for ranging, with their allocations.
  task automatic onus_ranging(int first, int count, int allocs, int profile, int first_alloc = -1);
    for (int o = first; o < first + count; o++) begin
      onu_t e;
      e.preset = 0;
      e.mode = MODE_RANGE;
      e.prof = profile;
      e.first = (first_alloc < 0) ? o * allocs : first_alloc + (o - first) * allocs;
      e.count = allocs;
      onu_write(o, e);
    end
  endtask

  // Sets the required EqD of an ONU, its round trip following from T_EQ.
  function automatic void onu_delay(int o, int unsigned eqd_bits);
    pop.eqd_req[o] = eqd_bits;
    pop.rtt_bits[o] = 32 * sh_teq - eqd_bits;
  endfunction

  // ONUs 0 to count - 1 answer discovery, with their EqDs spread evenly from 0 to eqd_max.
  function automatic void discovery_answers(int count, int eqd_max);
    for (int o = 0; o < count; o++) begin
      onu_delay(o, int'((longint'(o) * eqd_max) / (count - 1)));
      pop.disc_answer[o] = 1'b1;
    end
  endfunction

  // ONUs 0 to onus - 1 in preset mode with one loaded allocation each, measured and lit.
  task automatic monitor_population(int onus, output int ready_frame);
    int sf;
    pop.place_onus(sh_teq);
    pop.meas_on = 1'b1;
    pop.energy_on = 1'b1;
    onus_preset(0, onus, 1, 0);
    for (int o = 0; o < onus; o++) begin
      sla_set(o, 64 * 50, 64 * 400, 20000, 8, o);
      pop.load[o] = 64 * 300;
    end
    commit(1'b1, 0, -1, sf);
    ready_frame = service_frame(sf, onus);
  endtask

  // Waits until the reference model has the ONU in the given state.
  task automatic wait_onu_state(int o, int state, int frames, string what);
    int limit = tb_frame + frames;
    while (sb.model.onu_state[o] != state && tb_frame < limit) @(posedge clk);
    if (sb.model.onu_state[o] != state)
      fail($sformatf("ONU %0d not %s within %0d frames (model state %0d)", o, what, frames,
                     sb.model.onu_state[o]));
  endtask

  // Reads count entries of the discovery log against the model, then the empty log.
  task automatic disc_log_expect(int count, string what);
    bit [31:0] value;
    bit [31:0] want;
    for (int i = 0; i < count; i++) begin
      want = sb.model.ref_disc_log_read();
      reg_read(REG_DISC_LOG, value);
      if (value != want) fail($sformatf("DISC_LOG entry %0d %s reads 0x%08h, expected 0x%08h", i, what, value, want));
    end
    reg_expect(REG_DISC_LOG_LEVEL, 0, 32'h3F, {"DISC_LOG_LEVEL ", what});
    reg_expect(REG_DISC_LOG, 32'h0, 32'hFFFF_FFFF, {"DISC_LOG ", what, ", when empty"});
  endtask

  // Reads the ONU context and compares its EqD and state with the model.
  task automatic onu_ctx_expect(int o);
    bit [127:0] entry;
    bit [63:0] want = sb.model.ref_onu_ctx(o);
    table_read(TBL_OCTX, o, entry);
    if (entry[26:24] != want[26:24] || entry[21:0] != want[21:0])
      fail($sformatf("ONU %0d context state %0d EqD %0d, model state %0d EqD %0d", o, entry[26:24],
                     entry[21:0], want[26:24], want[21:0]));
  endtask

  task automatic reg_count_expect(bit [11:0] addr, longint unsigned want, string name);
    bit [31:0] value;
    reg_read(addr, value);
    if (value != want) fail($sformatf("counter %s reads %0d, model %0d", name, value, want));
    else note($sformatf("counter %s = %0d", name, value));
  endtask

  // Counters of ranging and the monitor against the model; ROGUE_EN leaves the rogue count out.
  task automatic monitor_counters_expect();
    reg_count_expect(REG_CNT_RANGE_FAIL, sb.model.n_range_fail, "RANGE_FAIL");
    reg_count_expect(REG_CNT_DISC_OVF, sb.model.n_disc_ovf, "DISC_OVF");
    reg_count_expect(REG_CNT_MON_UNMATCHED, sb.model.n_unmatched, "MON_UNMATCHED");
    reg_count_expect(REG_CNT_MON_MISSING, sb.model.n_missing, "MON_MISSING");
    reg_count_expect(REG_CNT_MON_SUSPEND, sb.model.n_suspend, "MON_SUSPEND");
    reg_count_expect(REG_CNT_ROGUE_TOTAL, ROGUE_EN ? sb.model.n_rogue : 0, "ROGUE_TOTAL");
  endtask

  // Reads a register until it holds the expected value; it must do so within 8 cycles of
  // the event plus the read's own crossing.
  task automatic reg_expect_soon(bit [11:0] addr, bit [31:0] want, bit [31:0] mask, string name);
    bit [31:0] value;
    longint start = cycle;
    do reg_read(addr, value); while ((value & mask) != (want & mask) && cycle < start + 2000);
    if ((value & mask) != (want & mask))
      fail($sformatf("%s reads 0x%08h, expected 0x%08h", name, value, want));
    else if (cycle - start > 8 + 40)
      fail($sformatf("%s took %0d cycles to show its event", name, cycle - start));
    else note($sformatf("%s shows its event within %0d cycles", name, cycle - start));
  endtask

  task automatic flag_expect(int bit_index, bit want, string name);
    bit [31:0] value;
    flags_read(value);
    if (value[bit_index] != want) fail($sformatf("flag %s reads %0d, expected %0d", name, value[bit_index], want));
  endtask

  // TESTS
`include "saturate_64.sv"
`include "strobe_cross.sv"
`include "strobe_short.sv"
`include "strobe_realign.sv"
`include "strobe_passed.sv"
`include "map_deadline.sv"
`include "commit_traffic.sv"
`include "commit_flag_clear.sv"
`include "reset_rst.sv"
`include "reset_axi.sv"
`include "reset_axi_inflight.sv"
`include "reset_axi_write.sv"
`include "report_full.sv"
`include "report_drop.sv"
`include "map_backpressure.sv"
`include "poll_zero.sv"
`include "rotation_512.sv"
`include "surplus_capped.sv"
`include "share_1024.sv"
`include "smoke.sv"
`include "regs_reset.sv"
`include "stat_counts.sv"
`include "min_options.sv"
`include "commit_records.sv"
`include "notice_load.sv"
`include "notice_late.sv"
`include "notice_corner.sv"
`include "notice_reset.sv"
`include "notice_qw.sv"
`include "range_drift.sv"
`include "range_max.sv"
`include "range_again.sv"
`include "drift_window.sv"
`include "drift_midburst.sv"
`include "range_log.sv"
`include "range_rst.sv"
`include "mon_dense.sv"
`include "range_split.sv"
`include "range_frame_end.sv"
`include "range_short.sv"
`include "notice_short.sv"
`include "report_return.sv"
`include "stat_saturate.sv"
`include "notice_expired.sv"
`include "commit_range_fit.sv"
`include "commit_index.sv"
`include "commit_profile_index.sv"
`include "commit_cutoff.sv"
`include "swap_deadline.sv"
`include "swap_move.sv"
`include "swap_keep.sv"
`include "swap_all.sv"
`include "rogue_early.sv"
`include "realign_busy.sv"
`include "realign_twice.sv"
`include "realign_deadline.sv"
`include "range_slip.sv"
`include "range_slip_realign.sv"
`include "range_slip_twice.sv"
`include "cutoff_drain.sv"
`include "admission_pinned.sv"
`include "cutoff_swap.sv"
`include "commit_window_read.sv"
`include "swap_update_order.sv"
`include "slip_burst.sv"
`include "swap_realign_eqd.sv"
`include "swap_realign_load.sv"
`include "run_enable_swap.sv"
`include "run_tables_swap.sv"
`include "run_kept_swap.sv"

  // Each test starts from its own initial block, so that every test compiles on its own.
  bit test_go = 1'b0;
  string test_names[$] = '{"saturate_64", "strobe_cross", "map_deadline", "commit_traffic",
                           "commit_flag_clear", "reset_rst", "reset_axi", "reset_axi_inflight",
                           "reset_axi_write",
                           "report_full", "report_drop", "map_backpressure", "poll_zero",
                           "rotation_512", "surplus_capped", "share_1024", "smoke",
                           "regs_reset", "stat_counts", "min_options", "commit_records",
                           "notice_load", "notice_late", "notice_corner", "notice_reset",
                           "notice_qw", "range_drift", "range_max", "range_again",
                           "drift_window", "range_log", "range_rst", "strobe_realign",
                           "mon_dense", "range_split", "range_frame_end", "strobe_short",
                           "range_short", "notice_short",
                           "report_return", "stat_saturate", "notice_expired",
                           "commit_range_fit", "commit_index", "commit_profile_index", "commit_cutoff",
                           "swap_deadline", "swap_move", "rogue_early", "swap_keep",
                           "swap_all", "realign_busy", "realign_backlog", "strobe_passed", "realign_twice",
                           "realign_deadline", "range_slip", "cutoff_drain", "admission_pinned",
                           "cutoff_swap", "drift_midburst", "range_slip_realign", "range_slip_twice",
                           "commit_window_read", "swap_update_order", "slip_burst", "swap_realign_eqd",
                           "swap_realign_load", "run_enable_swap", "run_tables_swap",
                           "run_kept_swap"};

`define PK_TEST(name) \
  initial begin \
    wait (test_go); \
    if (test_name == `"name`") begin \
      test_``name(); \
      finish_test(); \
    end \
  end

  `PK_TEST(saturate_64)
  `PK_TEST(strobe_cross)
  `PK_TEST(map_deadline)
  `PK_TEST(commit_traffic)
  `PK_TEST(commit_flag_clear)
  `PK_TEST(reset_rst)
  `PK_TEST(reset_axi)
  `PK_TEST(reset_axi_inflight)
  `PK_TEST(reset_axi_write)
  `PK_TEST(report_full)
  `PK_TEST(report_drop)
  `PK_TEST(map_backpressure)
  `PK_TEST(poll_zero)
  `PK_TEST(rotation_512)
  `PK_TEST(surplus_capped)
  `PK_TEST(share_1024)
  `PK_TEST(smoke)
  `PK_TEST(regs_reset)
  `PK_TEST(stat_counts)
  `PK_TEST(min_options)
  `PK_TEST(commit_records)
  `PK_TEST(notice_load)
  `PK_TEST(notice_late)
  `PK_TEST(notice_corner)
  `PK_TEST(notice_reset)
  `PK_TEST(notice_qw)
  `PK_TEST(range_drift)
  `PK_TEST(range_max)
  `PK_TEST(range_again)
  `PK_TEST(drift_window)
  `PK_TEST(range_log)
  `PK_TEST(range_rst)
  `PK_TEST(strobe_realign)
  `PK_TEST(mon_dense)
  `PK_TEST(range_split)
  `PK_TEST(range_frame_end)
  `PK_TEST(strobe_short)
  `PK_TEST(range_short)
  `PK_TEST(notice_short)
  `PK_TEST(report_return)
  `PK_TEST(stat_saturate)
  `PK_TEST(notice_expired)
  `PK_TEST(commit_range_fit)
  `PK_TEST(commit_index)
  `PK_TEST(commit_profile_index)
  `PK_TEST(commit_cutoff)
  `PK_TEST(swap_deadline)
  `PK_TEST(swap_move)
  `PK_TEST(rogue_early)
  `PK_TEST(swap_keep)
  `PK_TEST(swap_all)
  `PK_TEST(realign_busy)
  `PK_TEST(realign_backlog)
  `PK_TEST(strobe_passed)
  `PK_TEST(realign_twice)
  `PK_TEST(realign_deadline)
  `PK_TEST(range_slip)
  `PK_TEST(cutoff_drain)
  `PK_TEST(admission_pinned)
  `PK_TEST(cutoff_swap)
  `PK_TEST(drift_midburst)
  `PK_TEST(range_slip_realign)
  `PK_TEST(range_slip_twice)
  `PK_TEST(commit_window_read)
  `PK_TEST(swap_update_order)
  `PK_TEST(slip_burst)
  `PK_TEST(swap_realign_eqd)
  `PK_TEST(swap_realign_load)
  `PK_TEST(run_enable_swap)
  `PK_TEST(run_tables_swap)
  `PK_TEST(run_kept_swap)

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("WATCHDOG=%d", watchdog));
    $display("test %s seed %0d watchdog %0d cycles", test_name, seed, watchdog);
    rpt.seed_rng(seed * 3 + 1);
    sink.seed_rng(seed * 5 + 2);
    pop.seed_rng(seed * 7 + 3);
    ntc_rng = seed * 11 + 5;
    sb.model.notice_en = NOTICE_EN != 0;
    mirror_reset();
    if (test_name inside {test_names}) test_go = 1'b1;
    else begin
      fail($sformatf("unknown test %s", test_name));
      finish_test();
    end
  end

endmodule
