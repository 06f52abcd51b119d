`timescale 1ns / 1ps
`include "pk_defs.vh"

module tb_csr;

  // The min build clears all three. Absent units then read 0 and make no requests.
  parameter int NOTICE_EN = 1;
  parameter int STAT_EN = 1;
  parameter int ROGUE_EN = 1;

  // CLOCKS AND RESETS
  logic clk = 1'b0;
  logic aclk = 1'b0;
  logic rst = 1'b1;
  logic aresetn = 1'b0;

  always #0.9375 clk = ~clk;
  always #2.5 aclk = ~aclk;

  // AXI
  logic [  11:0] awaddr = '0;
  logic          awvalid = 1'b0;
  logic          awready;
  logic [  31:0] wdata = '0;
  logic [   3:0] wstrb = 4'hF;
  logic          wvalid = 1'b0;
  logic          wready;
  logic [   1:0] bresp;
  logic          bvalid;
  logic          bready = 1'b0;
  logic [  11:0] araddr = '0;
  logic          arvalid = 1'b0;
  logic          arready;
  logic [  31:0] rdata;
  logic [   1:0] rresp;
  logic          rvalid;
  logic          rready = 1'b0;
  logic          irq;

  // CLK-SIDE STIMULUS
  logic [   7:0] unit_init_done = 8'hFF;
  logic          sys_ready;
  logic [  31:0] tb_frame = '0;
  logic [  16:0] tb_fcyc = '0;
  logic          tb_sf_start = 1'b0;
  logic          tb_locked = 1'b0;
  logic [  16:0] tb_snap_word = '0;
  logic [  16:0] tb_snap_fcyc = '0;
  logic          snap_req;
  logic          dba_busy = 1'b0;
  logic [  16:0] cfg_cutoff;
  logic [  16:0] cfg_deadline;
  logic [   7:0] run_poll_period;
  logic [  15:0] run_poll_words;
  logic [   7:0] run_poll_limit;
  logic [   7:0] run_stale_frames;
  logic [  16:0] cfg_qw_allow;
  logic [  17:0] cfg_abort_lead;
  logic [  21:0] cfg_eqd_max;
  logic [  15:0] cfg_resp_time;
  logic [  63:0] cfg_prof0;
  logic [ 255:0] run_profiles;
  logic          cfg_bank;
  logic          run_bank;
  logic          bank_hold = 1'b0;
  logic [   9:0] run_ovh_max;
  logic [2047:0] cfg_pinned;
  logic [ 159:0] cfg_pin_order;
  logic [   5:0] cfg_pin_count;
  logic          cfg_swap;
  logic [ 255:0] cfg_onu_changed;
  logic [ 255:0] cfg_block_moved;
  logic          moved_wr_en;
  logic [  10:0] moved_wr_addr;
  logic          moved_wr_data;
  logic          dba_sla_rd_en = 1'b0;
  logic [   9:0] dba_sla_rd_addr = '0;
  logic          rpt_sla_rd_en = 1'b0;
  logic [   9:0] rpt_sla_rd_addr = '0;
  logic          rpt_sla_rd_gnt;
  logic          sla_rd_valid_dba;
  logic          sla_rd_valid_rpt;
  logic [ 127:0] sla_rd_data;
  logic          dba_onu_rd_en = 1'b0;
  logic [   7:0] dba_onu_rd_addr = '0;
  logic          range_onu_rd_en = 1'b0;
  logic [   7:0] range_onu_rd_addr = '0;
  logic          range_onu_rd_gnt;
  logic          onu_rd_valid_dba;
  logic          onu_rd_valid_range;
  logic [  63:0] onu_rd_data;
  logic          dbg_req;
  logic          dbg_sel;
  logic [   9:0] dbg_addr;
  logic          dbg_ack = 1'b0;
  logic [ 127:0] dbg_rdata = '0;
  logic          ev_deadline = 1'b0;
  logic          ev_pin_drop = 1'b0;
  logic          tb_missing = 1'b0;
  logic          tb_slip = 1'b0;
  logic          ev_rpt_accepted = 1'b0;
  logic [   5:0] ev_rpt_drop = '0;
  logic          ev_stale = 1'b0;
  logic          ev_map_sent = 1'b0;
  logic          ev_map_abort = 1'b0;
  logic          ev_cut = 1'b0;
  logic          ev_brx_late = 1'b0;
  logic [ 255:0] cfg_pin_onu;
  logic [  63:0] cfg_pin_prof;
  logic [  15:0] cfg_disc_period;
  logic [  16:0] cfg_disc_spread;
  logic [   3:0] cfg_range_retry;
  logic          disc_now;
  logic [  15:0] cfg_drift_window;
  logic [  15:0] cfg_drift_thresh;
  logic [   3:0] cfg_drift_shift;
  logic [   7:0] cfg_miss_limit;
  logic          ev_ntc_accepted = 1'b0;
  logic [   6:0] ev_ntc_miss = '0;
  logic          ev_range_fail = 1'b0;
  logic [   7:0] range_fail_onu = '0;
  logic          ev_ranged = 1'b0;
  logic          ev_disc_ovf = 1'b0;
  logic          ev_mon_unmatched = 1'b0;
  logic          ev_mon_missing = 1'b0;
  logic          ev_mon_suspend = 1'b0;
  logic [   7:0] mon_suspend_onu = '0;
  logic [   1:0] mon_suspend_cause = '0;
  logic [   1:0] ev_rogue = '0;
  logic [  31:0] rogue_frame_count = '0;
  logic [  21:0] disc_log_data = '0;
  logic          disc_log_valid = 1'b0;
  logic [   5:0] disc_log_level = '0;
  logic          disc_log_pop;
  logic          stat_req;
  logic [   1:0] stat_op;
  logic [   9:0] stat_index;
  logic          stat_sel;
  logic          stat_ack = 1'b0;
  logic [  47:0] stat_rdata = '0;
  logic          stat_busy = 1'b0;

  pk_csr #(
      .NOTICE_EN(NOTICE_EN),
      .STAT_EN  (STAT_EN),
      .ROGUE_EN (ROGUE_EN)
  ) dut (
      .s_axil_aclk       (aclk),
      .s_axil_aresetn    (aresetn),
      .s_axil_awaddr     (awaddr),
      .s_axil_awvalid    (awvalid),
      .s_axil_awready    (awready),
      .s_axil_wdata      (wdata),
      .s_axil_wstrb      (wstrb),
      .s_axil_wvalid     (wvalid),
      .s_axil_wready     (wready),
      .s_axil_bresp      (bresp),
      .s_axil_bvalid     (bvalid),
      .s_axil_bready     (bready),
      .s_axil_araddr     (araddr),
      .s_axil_arvalid    (arvalid),
      .s_axil_arready    (arready),
      .s_axil_rdata      (rdata),
      .s_axil_rresp      (rresp),
      .s_axil_rvalid     (rvalid),
      .s_axil_rready     (rready),
      .irq               (irq),
      .clk               (clk),
      .rst               (rst),
      .unit_init_done    (unit_init_done),
      .sys_ready         (sys_ready),
      .tb_frame          (tb_frame),
      .tb_fcyc           (tb_fcyc),
      .tb_sf_start       (tb_sf_start),
      .tb_locked         (tb_locked),
      .tb_snap_word      (tb_snap_word),
      .tb_snap_fcyc      (tb_snap_fcyc),
      .snap_req          (snap_req),
      .dba_busy          (dba_busy),
      .cfg_cutoff        (cfg_cutoff),
      .cfg_deadline      (cfg_deadline),
      .run_poll_period   (run_poll_period),
      .run_poll_words    (run_poll_words),
      .run_poll_limit    (run_poll_limit),
      .run_stale_frames  (run_stale_frames),
      .cfg_qw_allow      (cfg_qw_allow),
      .cfg_abort_lead    (cfg_abort_lead),
      .cfg_eqd_max       (cfg_eqd_max),
      .cfg_resp_time     (cfg_resp_time),
      .cfg_prof0         (cfg_prof0),
      .run_profiles      (run_profiles),
      .run_ovh_max       (run_ovh_max),
      .cfg_pinned        (cfg_pinned),
      .cfg_pin_onu       (cfg_pin_onu),
      .cfg_pin_prof      (cfg_pin_prof),
      .cfg_pin_order     (cfg_pin_order),
      .cfg_pin_count     (cfg_pin_count),
      .cfg_swap          (cfg_swap),
      .cfg_bank          (cfg_bank),
      .run_bank          (run_bank),
      .bank_hold         (bank_hold),
      .cfg_onu_changed   (cfg_onu_changed),
      .cfg_block_moved   (cfg_block_moved),
      .moved_wr_en       (moved_wr_en),
      .moved_wr_addr     (moved_wr_addr),
      .moved_wr_data     (moved_wr_data),
      .cfg_disc_period   (cfg_disc_period),
      .cfg_disc_spread   (cfg_disc_spread),
      .cfg_range_retry   (cfg_range_retry),
      .disc_now          (disc_now),
      .cfg_drift_window  (cfg_drift_window),
      .cfg_drift_thresh  (cfg_drift_thresh),
      .cfg_drift_shift   (cfg_drift_shift),
      .cfg_miss_limit    (cfg_miss_limit),
      .dba_sla_rd_en     (dba_sla_rd_en),
      .dba_sla_rd_addr   (dba_sla_rd_addr),
      .rpt_sla_rd_en     (rpt_sla_rd_en),
      .rpt_sla_rd_addr   (rpt_sla_rd_addr),
      .rpt_sla_rd_gnt    (rpt_sla_rd_gnt),
      .sla_rd_valid_dba  (sla_rd_valid_dba),
      .sla_rd_valid_rpt  (sla_rd_valid_rpt),
      .sla_rd_data       (sla_rd_data),
      .dba_onu_rd_en     (dba_onu_rd_en),
      .dba_onu_rd_addr   (dba_onu_rd_addr),
      .range_onu_rd_en   (range_onu_rd_en),
      .range_onu_rd_addr (range_onu_rd_addr),
      .range_onu_rd_gnt  (range_onu_rd_gnt),
      .onu_rd_valid_dba  (onu_rd_valid_dba),
      .onu_rd_valid_range(onu_rd_valid_range),
      .onu_rd_data       (onu_rd_data),
      .dbg_req           (dbg_req),
      .dbg_sel           (dbg_sel),
      .dbg_addr          (dbg_addr),
      .dbg_ack           (dbg_ack),
      .dbg_rdata         (dbg_rdata),
      .ev_deadline       (ev_deadline),
      .ev_pin_drop       (ev_pin_drop),
      .tb_missing        (tb_missing),
      .tb_slip           (tb_slip),
      .ev_rpt_accepted   (ev_rpt_accepted),
      .ev_rpt_drop       (ev_rpt_drop),
      .ev_stale          (ev_stale),
      .ev_map_sent       (ev_map_sent),
      .ev_map_abort      (ev_map_abort),
      .ev_cut            (ev_cut),
      .ev_brx_late       (ev_brx_late),
      .ev_ntc_accepted   (ev_ntc_accepted),
      .ev_ntc_miss       (ev_ntc_miss),
      .ev_range_fail     (ev_range_fail),
      .range_fail_onu    (range_fail_onu),
      .ev_ranged         (ev_ranged),
      .ev_disc_ovf       (ev_disc_ovf),
      .ev_mon_unmatched  (ev_mon_unmatched),
      .ev_mon_missing    (ev_mon_missing),
      .ev_mon_suspend    (ev_mon_suspend),
      .mon_suspend_onu   (mon_suspend_onu),
      .mon_suspend_cause (mon_suspend_cause),
      .ev_rogue          (ev_rogue),
      .rogue_frame_count (rogue_frame_count),
      .disc_log_data     (disc_log_data),
      .disc_log_valid    (disc_log_valid),
      .disc_log_level    (disc_log_level),
      .disc_log_pop      (disc_log_pop),
      .stat_req          (stat_req),
      .stat_op           (stat_op),
      .stat_index        (stat_index),
      .stat_sel          (stat_sel),
      .stat_ack          (stat_ack),
      .stat_rdata        (stat_rdata),
      .stat_busy         (stat_busy)
  );

  // REGISTER MAP
  localparam logic [11:0] R_ID = 12'h000;
  localparam logic [11:0] R_VERSION = 12'h004;
  localparam logic [11:0] R_CAP = 12'h008;
  localparam logic [11:0] R_CTRL = 12'h010;
  localparam logic [11:0] R_STATUS = 12'h014;
  localparam logic [11:0] R_REFUSE = 12'h018;
  localparam logic [11:0] R_FLAGS = 12'h020;
  localparam logic [11:0] R_IRQ_EN = 12'h024;
  localparam logic [11:0] R_TIME_FRAME = 12'h030;
  localparam logic [11:0] R_TIME_WORD = 12'h034;
  localparam logic [11:0] R_TIME_CYCLE = 12'h038;
  localparam logic [11:0] R_CNT = 12'h040;
  localparam logic [11:0] R_CUTOFF = 12'h080;
  localparam logic [11:0] R_DEADLINE = 12'h084;
  localparam logic [11:0] R_POLL = 12'h088;
  localparam logic [11:0] R_STALE = 12'h08C;
  localparam logic [11:0] R_QW_ALLOW = 12'h090;
  localparam logic [11:0] R_T_EQ = 12'h094;
  localparam logic [11:0] R_TX_LATENCY = 12'h098;
  localparam logic [11:0] R_EQD_MAX = 12'h09C;
  localparam logic [11:0] R_RESP_TIME = 12'h0A0;
  localparam logic [11:0] R_PROF = 12'h100;
  localparam logic [11:0] R_PIN = 12'h200;
  localparam logic [11:0] R_TBL_CMD = 12'h300;
  localparam logic [11:0] R_TBL_DATA = 12'h310;
  localparam logic [11:0] R_CNT2 = 12'h0C0;
  localparam logic [11:0] R_DISC_PERIOD = 12'h0A4;
  localparam logic [11:0] R_DISC_SPREAD = 12'h0A8;
  localparam logic [11:0] R_RANGE_RETRY = 12'h0AC;
  localparam logic [11:0] R_RANGE_CMD = 12'h0B0;
  localparam logic [11:0] R_DRIFT_WINDOW = 12'h0B4;
  localparam logic [11:0] R_DRIFT_THRESH = 12'h0B8;
  localparam logic [11:0] R_MISS_LIMIT = 12'h0BC;
  localparam logic [11:0] R_STAT_INDEX = 12'h320;
  localparam logic [11:0] R_STAT_LO = 12'h324;
  localparam logic [11:0] R_STAT_HI = 12'h328;
  localparam logic [11:0] R_STAT_CLEAR = 12'h32C;
  localparam logic [11:0] R_STAT_STATUS = 12'h330;
  localparam logic [11:0] R_DISC_LOG = 12'h340;
  localparam logic [11:0] R_DISC_LEVEL = 12'h344;
  localparam logic [11:0] R_MON_ONU = 12'h350;
  localparam logic [11:0] R_RANGE_ONU = 12'h354;

  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;
  localparam int AXI_TIMEOUT = 20000;  // aclk cycles per access

  int errors = 0;
  int checks = 0;
  string phase = "start";

  task automatic check(input bit cond, input string what);
    checks++;
    if (!cond) begin
      errors++;
      $display("ERROR [%s] %s at %0t", phase, what, $time);
    end
  endtask

  task automatic check_eq(input logic [127:0] got, input logic [127:0] exp, input string what);
    checks++;
    if (got !== exp) begin
      errors++;
      $display("ERROR [%s] %s: got 0x%0h, expected 0x%0h at %0t", phase, what, got, exp, $time);
    end
  endtask

  // AXI MASTER
  // Signals change on the falling edge; a handshake seen there completes on the next rising edge.
  // With hold above 0 the master keeps its ready low for that many cycles of a
  // valid response, which must stay unchanged until the handshake.
  task automatic axi_write(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
                           input int order, output logic [1:0] resp, input int hold = 0);
    int t;
    bit aw_hs;
    bit w_hs;
    t = 0;
    @(negedge aclk);
    if (order != 2) begin
      awaddr  = addr;
      awvalid = 1'b1;
    end
    if (order != 1) begin
      wdata  = data;
      wstrb  = strb;
      wvalid = 1'b1;
    end
    while (1) begin
      aw_hs = awvalid && awready;
      w_hs  = wvalid && wready;
      @(negedge aclk);
      if (aw_hs) awvalid = 1'b0;
      if (w_hs) wvalid = 1'b0;
      if (order == 1 && t > 3) begin
        wdata  = data;
        wstrb  = strb;
        wvalid = 1'b1;
        order  = 0;
      end
      if (order == 2 && t > 3) begin
        awaddr  = addr;
        awvalid = 1'b1;
        order   = 0;
      end
      if (!awvalid && !wvalid && order == 0) break;
      t++;
      if (t > AXI_TIMEOUT) begin
        $display("FAIL tb_csr: write 0x%0h address or data never accepted", addr);
        $finish;
      end
    end
    if (hold == 0) bready = 1'b1;
    while (!bvalid) begin
      @(negedge aclk);
      t++;
      if (t > AXI_TIMEOUT) begin
        $display("FAIL tb_csr: write 0x%0h got no response", addr);
        $finish;
      end
    end
    resp = bresp;
    repeat (hold) begin
      @(negedge aclk);
      check(bvalid, "BVALID held while BREADY is low");
      check_eq(bresp, resp, "BRESP held while BREADY is low");
    end
    bready = 1'b1;
    @(negedge aclk);
    bready = 1'b0;
  endtask

  task automatic axi_read(input logic [11:0] addr, output logic [31:0] data,
                          output logic [1:0] resp, input int hold = 0);
    int t;
    bit ar_hs;
    t = 0;
    @(negedge aclk);
    araddr  = addr;
    arvalid = 1'b1;
    while (1) begin
      ar_hs = arready;
      @(negedge aclk);
      if (ar_hs) break;
      t++;
      if (t > AXI_TIMEOUT) begin
        $display("FAIL tb_csr: read 0x%0h address never accepted", addr);
        $finish;
      end
    end
    arvalid = 1'b0;
    if (hold == 0) rready = 1'b1;
    while (!rvalid) begin
      @(negedge aclk);
      t++;
      if (t > AXI_TIMEOUT) begin
        $display("FAIL tb_csr: read 0x%0h got no response", addr);
        $finish;
      end
    end
    data = rdata;
    resp = rresp;
    repeat (hold) begin
      @(negedge aclk);
      check(rvalid, "RVALID held while RREADY is low");
      check_eq(rresp, resp, "RRESP held while RREADY is low");
      check_eq(rdata, data, "RDATA held while RREADY is low");
    end
    rready = 1'b1;
    @(negedge aclk);
    rready = 1'b0;
  endtask

  task automatic wr(input logic [11:0] addr, input logic [31:0] data);
    logic [1:0] resp;
    axi_write(addr, data, 4'hF, $urandom_range(0, 2), resp);
    check_eq(resp, OKAY, $sformatf("BRESP of write 0x%03h", addr));
  endtask

  task automatic wr_resp(input logic [11:0] addr, input logic [31:0] data, input logic [1:0] exp);
    logic [1:0] resp;
    axi_write(addr, data, 4'hF, 0, resp);
    check_eq(resp, exp, $sformatf("BRESP of write 0x%03h", addr));
  endtask

  task automatic rd(input logic [11:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    axi_read(addr, data, resp);
    check_eq(resp, OKAY, $sformatf("RRESP of read 0x%03h", addr));
  endtask

  task automatic rd_check(input logic [11:0] addr, input logic [31:0] exp);
    logic [31:0] data;
    rd(addr, data);
    check_eq(data, exp, $sformatf("read 0x%03h", addr));
  endtask

  // TABLE WINDOW
  task automatic tbl_write(input int table_no, input int index, input logic [127:0] entry,
                           input logic [1:0] exp);
    for (int w = 0; w < 4; w++) wr(R_TBL_DATA + 12'(4 * w), entry[w*32+:32]);
    wr_resp(R_TBL_CMD, {1'b1, 12'd0, 3'(table_no), 6'd0, 10'(index)}, exp);
  endtask

  task automatic tbl_read(input int table_no, input int index, output logic [127:0] entry);
    logic [31:0] word;
    wr(R_TBL_CMD, {1'b0, 12'd0, 3'(table_no), 6'd0, 10'(index)});
    for (int w = 0; w < 4; w++) begin
      rd(R_TBL_DATA + 12'(4 * w), word);
      entry[w*32+:32] = word;
    end
  endtask

  function automatic logic [127:0] onu_entry(input int mode, input int prof, input int first,
                                             input int count, input int preset);
    logic [127:0] e;
    e = '0;
    e[`PK_ONU_PRESET] = 22'(preset);
    e[`PK_ONU_MODE] = 2'(mode);
    e[`PK_ONU_PROF] = 2'(prof);
    e[`PK_ONU_FIRST] = 10'(first);
    e[`PK_ONU_COUNT] = 5'(count);
    return e;
  endfunction

  function automatic logic [127:0] sla_entry(input int fixed, input int assured, input int maxr,
                                             input int weight, input int onu, input bit en);
    logic [127:0] e;
    e = '0;
    e[`PK_SLA_FIXED] = 23'(fixed);
    e[`PK_SLA_ASSURED] = 23'(assured);
    e[`PK_SLA_MAXR] = 17'(maxr);
    e[`PK_SLA_WEIGHT] = 8'(weight);
    e[`PK_SLA_ONU] = 8'(onu);
    e[`PK_SLA_EN] = en;
    return e;
  endfunction

  // CLK-SIDE MODELS
  // The moved bits as pk_rpt holds them, both banks
  logic moved_bits[2][`PK_NUM_ALLOC];

  always @(posedge clk) begin
    if (moved_wr_en) moved_bits[moved_wr_addr[10]][moved_wr_addr[9:0]] <= moved_wr_data;
  end

  longint cyc = 0;
  logic [16:0] word_now;
  assign word_now = 17'((tb_frame * 7) & 32'h1FFFF);

  always @(posedge clk) begin
    cyc <= cyc + 1;
    tb_frame <= tb_frame + 1;
    tb_fcyc <= 17'((tb_frame * 3) & 32'h1FFFF);
    if (snap_req) begin
      tb_snap_word <= word_now;
      tb_snap_fcyc <= tb_fcyc;
    end
  end

  // Context debug port: answers after a random delay, or holds while dbg_hold is set.
  bit dbg_hold = 1'b0;
  int dbg_reqs = 0;

  function automatic logic [127:0] ctx_value(input logic sel, input logic [9:0] addr);
    return sel ? {64'd0, 32'hC0DE_0000 | 32'(addr), 32'h5A5A_0000 ^ 32'(addr)}
               : {32'hA110_0000 | 32'(addr), 32'h1234_5678, ~32'(addr), 32'h0BAD_F00D};
  endfunction

  initial begin
    forever begin
      @(posedge clk);
      if (dbg_req && !dbg_ack) begin
        int delay;
        delay = $urandom_range(3, 40);
        repeat (delay) @(posedge clk);
        while (dbg_hold) @(posedge clk);
        if (dbg_req) begin
          dbg_reqs++;
          dbg_rdata <= ctx_value(dbg_sel, dbg_addr);
          dbg_ack   <= 1'b1;
          @(posedge clk);
          dbg_ack   <= 1'b0;
          dbg_rdata <= '0;
        end
      end
    end
  end

  // Random DBA reads on both table ports; the bound checker holds their latency.
  bit dba_noise = 1'b0;

  always @(negedge clk) begin
    if (dba_noise) begin
      dba_sla_rd_en   = ($urandom_range(0, 3) != 0);
      dba_sla_rd_addr = 10'($urandom);
      dba_onu_rd_en   = ($urandom_range(0, 1) != 0);
      dba_onu_rd_addr = 8'($urandom);
    end
  end

  // DBA read pressure as a run can apply it. The SLA port reads the allocations of one ONU in a
  // row, at most 16 after the commit check, and the ONU's end slot leaves a cycle free. The ONU
  // port reads at most one entry per cycle for the 256 ONUs of a pass. With dba_align set, a
  // table command starts in the cycle after a free one, the worst phase for the window.
  bit dba_press = 1'b0;
  bit dba_align = 1'b0;
  int sla_burst_max = 16;
  int onu_burst_max = 256;
  int sla_burst = 0;  // reads in a row so far
  int onu_burst = 0;

  always @(negedge clk) begin
    if (dba_press) begin
      if (dba_align && dut.cmd_go) begin
        dba_sla_rd_en = 1'b0;
        dba_onu_rd_en = 1'b0;
      end else begin
        dba_sla_rd_en = (sla_burst < sla_burst_max);
        dba_onu_rd_en = (onu_burst < onu_burst_max);
      end
      sla_burst = dba_sla_rd_en ? sla_burst + 1 : 0;
      onu_burst = dba_onu_rd_en ? onu_burst + 1 : 0;
      dba_sla_rd_addr = 10'($urandom);
      dba_onu_rd_addr = 8'($urandom);
    end
  end

  // Window wait of the last table command
  int win_denied = 0;  // cycles in which the active port refused the window
  int win_cycles = 0;  // cycles from the command to its end

  always @(posedge clk) begin
    if (dut.cmd_go) begin
      win_denied <= 0;
      win_cycles <= 0;
    end else if (dut.u_table.win_state_reg != 3'd0) begin
      win_cycles <= win_cycles + 1;
      if ((dut.u_table.sla_win_rd && !dut.u_table.sla_win_gnt) ||
          (dut.u_table.onu_win_rd && !dut.u_table.onu_win_gnt)) begin
        win_denied <= win_denied + 1;
      end
    end
  end

  // Superframe starts on request, and the swap monitor.
  int   swaps = 0;
  logic sf_prev = 1'b0;

  always @(posedge clk) begin
    sf_prev <= tb_sf_start;
    if (!rst && cfg_swap) begin
      swaps++;
      check(sf_prev, "cfg_swap in the cycle after tb_sf_start");
    end
  end

  task automatic sf_pulse();
    @(negedge clk);
    tb_sf_start = 1'b1;
    @(negedge clk);
    tb_sf_start = 1'b0;
  endtask

  task automatic clk_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_ready();
    int t;
    t = 0;
    while (!sys_ready) begin
      @(posedge clk);
      t++;
      if (t > 5000) begin
        $display("FAIL tb_csr: sys_ready never rose");
        $finish;
      end
    end
  endtask

  // WATCHDOG
  initial begin
    #20ms;
    $display("FAIL tb_csr: watchdog expired in phase %s", phase);
    $finish;
  end

  // TESTS
  logic [ 31:0] value;
  logic [  1:0] resp;
  logic [127:0] entry;

  task automatic test_reset_values();
    phase = "reset values";
    rd_check(R_ID, 32'h504B_4442);
    rd_check(R_VERSION, 32'h0001_0000);
    rd_check(R_CAP, {8'd10, 8'd8, 13'd0, 1'(ROGUE_EN), 1'(STAT_EN), 1'(NOTICE_EN)});
    rd_check(R_CTRL, 32'd0);
    rd_check(R_STATUS, 32'h0000_0002);
    rd_check(R_REFUSE, 32'd0);
    rd_check(R_FLAGS, 32'd0);
    rd_check(R_IRQ_EN, 32'd0);
    rd_check(R_TIME_WORD, 32'd0);
    rd_check(R_TIME_CYCLE, 32'd0);
    for (int c = 0; c < 16; c++) rd_check(R_CNT + 12'(4 * c), 32'd0);
    for (int c = 0; c < 16; c++) rd_check(R_CNT2 + 12'(4 * c), 32'd0);
    rd_check(R_DISC_PERIOD, 32'd0);
    rd_check(R_DISC_SPREAD, 32'd0);
    rd_check(R_RANGE_RETRY, 32'd3);
    rd_check(R_RANGE_CMD, 32'd0);
    rd_check(R_DRIFT_WINDOW, 32'd512);
    rd_check(R_DRIFT_THRESH, 32'h0004_0010);
    rd_check(R_MISS_LIMIT, 32'd4);
    rd_check(R_STAT_INDEX, 32'd0);
    rd_check(R_STAT_HI, 32'd0);
    rd_check(R_STAT_STATUS, 32'd0);
    rd_check(R_DISC_LOG, 32'd0);
    rd_check(R_DISC_LEVEL, 32'd0);
    rd_check(R_MON_ONU, 32'd0);
    rd_check(R_RANGE_ONU, 32'd0);
    check_eq(cfg_range_retry, 3, "cfg_range_retry");
    check_eq(cfg_drift_window, 512, "cfg_drift_window");
    check_eq(cfg_drift_thresh, 16, "cfg_drift_thresh");
    check_eq(cfg_drift_shift, 4, "cfg_drift_shift");
    check_eq(cfg_miss_limit, 4, "cfg_miss_limit");
    rd_check(R_CUTOFF, 32'd50000);
    rd_check(R_DEADLINE, 32'd60000);
    rd_check(R_POLL, 32'h0008_1008);
    rd_check(R_STALE, 32'd64);
    rd_check(R_QW_ALLOW, 32'd0);
    rd_check(R_T_EQ, 32'd10000);
    rd_check(R_TX_LATENCY, 32'd2000);
    rd_check(R_EQD_MAX, 32'd1600000);
    rd_check(R_RESP_TIME, 32'd0);
    for (int p = 0; p < 4; p++) begin
      rd_check(R_PROF + 12'(8 * p), {8'd80, 8'd32, 8'd64, 8'd32});
      rd_check(R_PROF + 12'(8 * p + 4), {16'd0, 8'd40, 8'd8});
    end
    for (int s = 0; s < 64; s++) rd_check(R_PIN + 12'(4 * s), 32'd0);
    rd_check(R_TBL_CMD, 32'd0);
    for (int w = 0; w < 4; w++) rd_check(R_TBL_DATA + 12'(4 * w), 32'd0);
    check_eq(cfg_cutoff, 50000, "cfg_cutoff");
    check_eq(cfg_deadline, 60000, "cfg_deadline");
    check_eq(cfg_abort_lead, 12000, "cfg_abort_lead");
    check_eq(run_ovh_max, 128, "run_ovh_max");
    check_eq(cfg_pin_count, 0, "cfg_pin_count");
    check_eq(run_poll_limit, 16, "run_poll_limit");
    check_eq(run_poll_words, 8, "run_poll_words");
    check_eq(run_poll_period, 8, "run_poll_period");
    check_eq(run_stale_frames, 64, "run_stale_frames");
    check_eq(cfg_eqd_max, 1600000, "cfg_eqd_max");
    check_eq(irq, 0, "irq after reset");
    // Tables read as zero after the sweep
    for (int t = 0; t < 4; t++) begin
      tbl_read(t, (t[0] ? 255 : 1023), entry);
      check_eq(entry, 0, $sformatf("table %0d last entry after the sweep", t));
      tbl_read(t, 0, entry);
      check_eq(entry, 0, $sformatf("table %0d entry 0 after the sweep", t));
    end
  endtask

  task automatic test_unmapped_and_strobe();
    phase = "unmapped and WSTRB";
    rd_check(12'h1FC, 32'd0);
    rd_check(12'h3F0, 32'd0);
    wr_resp(12'h1FC, 32'hFFFF_FFFF, OKAY);
    rd_check(12'h1FC, 32'd0);
    for (int s = 0; s < 4; s++) begin
      logic [3:0] strb;
      strb = (s == 0) ? 4'h0 : (s == 1) ? 4'h1 : (s == 2) ? 4'h7 : 4'hE;
      axi_write(R_IRQ_EN, 32'h0000_7FFF, strb, s % 3, resp);
      check_eq(resp, SLVERR, "BRESP of a partial-strobe write");
    end
    rd_check(R_IRQ_EN, 32'd0);
    axi_write(R_CUTOFF, 32'd40000, 4'h3, 0, resp);
    check_eq(resp, SLVERR, "BRESP of a partial-strobe shadow write");
    rd_check(R_CUTOFF, 32'd50000);
    rd_check(R_FLAGS, 32'd0);
  endtask

  // Pulses one event input for one clk cycle.
  task automatic pulse_event(input int which);
    @(negedge clk);
    case (which)
      0: tb_missing = 1'b1;
      1: tb_slip = 1'b1;
      2: ev_deadline = 1'b1;
      3: ev_map_abort = 1'b1;
      6: ev_rpt_drop = 6'b000001;
      7: ev_stale = 1'b1;
      12: ev_pin_drop = 1'b1;
      14: ev_brx_late = 1'b1;
      default: ;
    endcase
    @(negedge clk);
    tb_missing = 1'b0;
    tb_slip = 1'b0;
    ev_deadline = 1'b0;
    ev_map_abort = 1'b0;
    ev_rpt_drop = '0;
    ev_stale = 1'b0;
    ev_pin_drop = 1'b0;
    ev_brx_late = 1'b0;
  endtask

  task automatic test_flags_counters();
    int flag_list[8] = '{0, 1, 2, 3, 6, 7, 12, 14};
    int cnt_of[8] = '{11, 12, 10, 9, 1, 7, 15, 14};  // counter index of each event above
    phase = "flags and counters";
    foreach (flag_list[k]) begin
      pulse_event(flag_list[k]);
      clk_cycles(10);
      rd_check(R_FLAGS, 32'(1) << flag_list[k]);
      rd_check(R_CNT + 12'(4 * cnt_of[k]), 32'd1);
      wr(R_FLAGS, 32'(1) << flag_list[k]);
      rd_check(R_FLAGS, 32'd0);
      wr(R_CNT + 12'(4 * cnt_of[k]), 32'hDEAD_BEEF);
      rd_check(R_CNT + 12'(4 * cnt_of[k]), 32'd0);
    end

    // Every drop cause and the other counters
    for (int d = 0; d < 6; d++) begin
      @(negedge clk);
      ev_rpt_drop = 6'(1 << d);
      @(negedge clk);
      ev_rpt_drop = '0;
    end
    repeat (3) begin
      @(negedge clk);
      ev_rpt_accepted = 1'b1;
      ev_map_sent = 1'b1;
      ev_cut = 1'b1;
      @(negedge clk);
      ev_rpt_accepted = 1'b0;
      ev_map_sent = 1'b0;
      ev_cut = 1'b0;
    end
    clk_cycles(10);
    rd_check(R_CNT + 12'h00, 32'd3);
    for (int d = 0; d < 6; d++) rd_check(R_CNT + 12'(4 + 4 * d), 32'd1);
    rd_check(R_CNT + 12'h20, 32'd3);
    rd_check(R_CNT + 12'h34, 32'd3);
    rd_check(R_FLAGS, 32'(1) << `PK_FL_RPT_DROP);
    wr(R_FLAGS, 32'hFFFF_FFFF);
    for (int c = 0; c < 16; c++) wr(R_CNT + 12'(4 * c), 32'd0);

    // LOCK on the rising edge of tb_locked only
    @(negedge clk);
    tb_locked = 1'b1;
    clk_cycles(10);
    rd_check(R_FLAGS, 32'(1) << `PK_FL_LOCK);
    rd_check(R_STATUS, 32'h0000_0003);
    wr(R_FLAGS, 32'(1) << `PK_FL_LOCK);
    clk_cycles(10);
    rd_check(R_FLAGS, 32'd0);
    @(negedge clk);
    tb_locked = 1'b0;
    dba_busy  = 1'b1;
    clk_cycles(10);
    rd_check(R_STATUS, 32'h0000_0012);
    @(negedge clk);
    dba_busy = 1'b0;

    // Interrupt follows FLAGS and IRQ_EN
    pulse_event(14);
    clk_cycles(20);
    check_eq(irq, 0, "irq with IRQ_EN clear");
    wr(R_IRQ_EN, 32'(1) << 14);
    clk_cycles(20);
    check_eq(irq, 1, "irq with the flag enabled");
    wr(R_FLAGS, 32'(1) << 14);
    clk_cycles(20);
    check_eq(irq, 0, "irq after the flag was cleared");
    wr(R_IRQ_EN, 32'd0);
  endtask

  // An event meeting the clearing write, aligned on the clk-side take of that write. Offset 0 puts
  // the event input in the take cycle, offset 1 in the cycle after.
  task automatic test_clear_meets_event();
    phase = "clear meets event";
    for (int k = 0; k < 4; k++) begin
      wr(R_FLAGS, 32'hFFFF);
      wr(R_CNT + 12'h1C, 32'd0);
      pulse_event(7);
      clk_cycles(10);
      fork
        wr((k < 2) ? R_FLAGS : (R_CNT + 12'h1C), (k < 2) ? (32'(1) << `PK_FL_STALE) : 32'd0);
        begin
          @(negedge clk iff dut.hs_take);
          if (k % 2) @(negedge clk);
          ev_stale = 1'b1;
          @(negedge clk);
          ev_stale = 1'b0;
        end
      join
      clk_cycles(10);
      rd_check(R_FLAGS, 32'(1) << `PK_FL_STALE);
      rd_check(R_CNT + 12'h1C, (k < 2) ? 32'd2 : 32'd1);
    end
    wr(R_FLAGS, 32'hFFFF);
    wr(R_CNT + 12'h1C, 32'd0);
  endtask

  task automatic test_snapshot();
    logic [31:0] frame;
    phase = "time snapshot";
    for (int k = 0; k < 3; k++) begin
      rd(R_TIME_FRAME, frame);
      rd_check(R_TIME_WORD, (frame * 7) & 32'h1FFFF);
      rd_check(R_TIME_CYCLE, ((frame - 1) * 3) & 32'h1FFFF);
      clk_cycles($urandom_range(1, 50));
      rd_check(R_TIME_WORD, (frame * 7) & 32'h1FFFF);
    end
  endtask

  task automatic test_window();
    logic [127:0] e;
    phase = "table window";
    for (int k = 0; k < 6; k++) begin
      int a;
      a = (k == 0) ? 0 : (k == 1) ? 1023 : $urandom_range(0, 1023);
      e = {$urandom, $urandom, $urandom, $urandom};
      tbl_write(0, a, e, OKAY);
      tbl_read(0, a, entry);
      check_eq(entry, e, $sformatf("SLA shadow %0d read back", a));
      tbl_read(2, a, entry);
      check_eq(entry, 0, $sformatf("SLA active %0d before a commit", a));
      tbl_write(0, a, 0, OKAY);
    end
    for (int k = 0; k < 6; k++) begin
      int o;
      o = (k == 0) ? 0 : (k == 1) ? 255 : $urandom_range(0, 255);
      e = {64'd0, $urandom, $urandom};
      tbl_write(1, o, {64'hFFFF_FFFF_FFFF_FFFF, e[63:0]}, OKAY);
      tbl_read(1, o, entry);
      check_eq(entry, e, $sformatf("ONU shadow %0d read back, DATA2 and DATA3 cleared", o));
      tbl_write(1, o, 0, OKAY);
    end
    // Bad commands
    tbl_write(2, 5, 1, SLVERR);
    tbl_write(3, 5, 1, SLVERR);
    tbl_write(4, 5, 1, SLVERR);
    tbl_write(6, 5, 1, SLVERR);
    tbl_write(1, 256, 1, SLVERR);
    wr_resp(R_TBL_CMD, {1'b0, 12'd0, 3'd7, 6'd0, 10'd0}, SLVERR);
    wr_resp(R_TBL_CMD, {1'b0, 12'd0, 3'd3, 6'd0, 10'd300}, SLVERR);
    tbl_read(1, 5, entry);
    check_eq(entry, 0, "ONU shadow untouched by the refused write");
    tbl_read(0, 5, entry);
    check_eq(entry, 0, "SLA shadow untouched");
    // Contexts through the debug port
    for (int k = 0; k < 4; k++) begin
      int idx;
      idx = $urandom_range(0, 255);
      tbl_read(4 + (k % 2), idx, entry);
      check_eq(entry, ctx_value(1'(k % 2), 10'(idx)), $sformatf(
               "context table %0d entry %0d", 4 + k % 2, idx));
    end
  endtask

  // Commit that must be refused with the given reason and index.
  task automatic commit_refused(input int reason, input int index);
    int t;
    wr(R_FLAGS, 32'hFFFF);
    wr(R_CTRL, 32'd1);
    t = 0;
    do begin
      rd(R_CTRL, value);
      t++;
    end while (value[0] && t < 400);
    check_eq(value, 0, "CTRL.COMMIT clears after a refusal");
    rd_check(R_REFUSE, {4'd0, 12'(index), 12'd0, 4'(reason)});
    rd(R_FLAGS, value);
    check(value[`PK_FL_REFUSED], "REFUSED flag");
    check(!value[`PK_FL_SWAPPED], "no SWAPPED flag after a refusal");
  endtask

  // Commit that must pass: swap exactly at a superframe start, then copy-back.
  task automatic commit_pass();
    commit_pass_meeting(-1);
  endtask

  // With offset 0 or 1 the superframe start comes in the take cycle of a write clearing SWAPPED, or
  // in the cycle after it, and SWAPPED must stay set.
  task automatic commit_pass_meeting(input int offset);
    int t;
    int swaps_before;
    bit saw_pending;
    swaps_before = swaps;
    wr(R_FLAGS, 32'hFFFF);
    wr(R_CTRL, 32'd1);
    rd_check(R_CTRL, 32'd1);
    clk_cycles(12000);
    check_eq(swaps, swaps_before, "no swap before a superframe start");
    rd_check(R_CTRL, 32'd1);
    rd(R_FLAGS, value);
    check(!value[`PK_FL_REFUSED], "no REFUSED flag on a passing commit");
    // A second COMMIT write while pending is ignored
    wr(R_CTRL, 32'd1);
    if (offset < 0) sf_pulse();
    else begin
      fork
        wr(R_FLAGS, 32'(1) << `PK_FL_SWAPPED);
        begin
          @(negedge clk iff dut.hs_take);
          if (offset > 0) @(negedge clk);
          tb_sf_start = 1'b1;
          @(negedge clk);
          tb_sf_start = 1'b0;
        end
      join
    end
    clk_cycles(2);
    check_eq(swaps, swaps_before + 1, "one swap at the superframe start");
    t = 0;
    saw_pending = 0;
    do begin
      rd(R_CTRL, value);
      if (value[0]) saw_pending = 1;
      t++;
    end while (value[0] && t < 400);
    check(saw_pending, "COMMIT reads 1 during copy-back");
    check_eq(value, 0, "COMMIT reads 0 after copy-back");
    rd(R_FLAGS, value);
    check(value[`PK_FL_SWAPPED], "SWAPPED flag");
    sf_pulse();
    clk_cycles(4);
    check_eq(swaps, swaps_before + 1, "no second swap");
  endtask

  // Baseline: ONU 0 (preset, profile 0) owns 0 to 3, ONU 1 (ranging, profile 1) owns 4 and 5.
  // EQD_MAX of one word and QW_ALLOW of 137 leave room for a ranging window of 137 words.
  task automatic load_baseline();
    wr(R_EQD_MAX, 32'd32);
    wr(R_QW_ALLOW, 32'd137);
    tbl_write(1, 0, onu_entry(2, 0, 0, 4, 12345), OKAY);
    tbl_write(1, 1, onu_entry(1, 1, 4, 2, 0), OKAY);
    for (int a = 0; a < 4; a++) tbl_write(0, a, sla_entry(64 * 10, 64 * 20, 100, 10, 0, 1), OKAY);
    tbl_write(0, 4, sla_entry(64 * 5, 0, 10, 0, 1, 1), OKAY);
    tbl_write(0, 5, sla_entry(0, 0, 50, 3, 1, 1), OKAY);
  endtask

  task automatic test_commit_pass();
    logic [127:0] e;
    phase = "commit pass";
    load_baseline();
    wr(R_CUTOFF, 32'd40000);
    wr(R_DEADLINE, 32'd52000);
    wr(R_T_EQ, 32'd20000);
    wr(R_TX_LATENCY, 32'd1000);
    wr(R_POLL, 32'h0010_0404);
    wr(R_PROF + 12'h8, {8'd70, 8'd16, 8'd48, 8'd24});
    wr(R_PROF + 12'hC, {16'd0, 8'd30, 8'd6});
    commit_pass();
    rd(R_STATUS, value);
    check_eq(value[3], 1, "STATUS.BANK after the first swap");
    check_eq(cfg_cutoff, 40000, "active cutoff");
    check_eq(cfg_deadline, 52000, "active deadline");
    check_eq(cfg_abort_lead, 21000, "active abort lead");
    check_eq(run_poll_period, 4, "active poll period");
    check_eq(run_poll_limit, 4, "active poll limit");
    check_eq(run_poll_words, 16, "active poll words");
    check_eq(run_profiles[64+:48], {8'd30, 8'd6, 8'd70, 8'd16, 8'd48, 8'd24}, "active profile 1");
    check_eq(run_ovh_max, 128, "active largest overhead");
    check_eq(cfg_onu_changed[0], 1, "ONU 0 changed to preset");
    check_eq(cfg_onu_changed[1], 1, "ONU 1 changed to ranging");
    check_eq(cfg_onu_changed[255:2], 0, "other ONUs unchanged");
    // From an empty table every entry written moves, and both blocks move
    for (int a = 0; a < 8; a++) check_eq(moved_bits[1][a], a < 6, $sformatf("moved bit %0d", a));
    check_eq(cfg_block_moved, 256'b11, "blocks of ONUs 0 and 1 moved");
    // Active equals shadow after copy-back
    for (int a = 0; a < 7; a++) begin
      tbl_read(2, a, e);
      tbl_read(0, a, entry);
      check_eq(e, entry, $sformatf("SLA active %0d equals shadow", a));
    end
    check_eq(e, 0, "SLA entry 6 stays zero");
    tbl_read(2, 3, e);
    check_eq(e, sla_entry(64 * 10, 64 * 20, 100, 10, 0, 1), "SLA active 3");
    tbl_read(3, 0, e);
    check_eq(e, onu_entry(2, 0, 0, 4, 12345), "ONU active 0");
    tbl_read(1, 1, e);
    check_eq(e, onu_entry(1, 1, 4, 2, 0), "ONU shadow 1 after copy-back");

    // Second commit: only ONU 0's PRESET changes, ONU 1's entry is rewritten unchanged
    phase = "commit changed vector";
    tbl_write(1, 0, onu_entry(2, 0, 0, 4, 999), OKAY);
    tbl_write(1, 1, onu_entry(1, 1, 4, 2, 0), OKAY);
    tbl_write(0, 2, sla_entry(64 * 11, 64 * 20, 100, 10, 0, 1), OKAY);
    tbl_write(0, 2, sla_entry(64 * 10, 64 * 20, 100, 10, 0, 1), OKAY);
    tbl_write(0, 4, sla_entry(64 * 5, 0, 10, 0, 0, 1), OKAY);
    tbl_write(0, 4, sla_entry(64 * 5, 0, 10, 0, 1, 1), OKAY);
    tbl_write(0, 7, sla_entry(0, 0, 50, 3, 1, 0), OKAY);
    commit_pass_meeting(0);
    // A rewrite back to the active entry keeps the allocation, the last write counts
    check_eq(moved_bits[0][2], 0, "allocation 2 kept");
    check_eq(moved_bits[0][4], 0, "allocation 4 kept");
    check_eq(moved_bits[0][7], 1, "allocation 7 disabled in both");
    check_eq(moved_bits[0][0], 0, "allocation 0 cleared after the first swap");
    check_eq(cfg_block_moved, 0, "no block moved by a PRESET change");
    for (int a = 0; a < 8; a++) check_eq(moved_bits[1][a], 0, "bank of the first swap cleared");
    rd(R_STATUS, value);
    check_eq(value[3], 0, "STATUS.BANK after the second swap");
    check_eq(cfg_onu_changed[0], 1, "ONU 0 PRESET change in preset mode");
    check_eq(cfg_onu_changed[255:1], 0, "only ONU 0 changed");
    tbl_read(2, 2, e);
    check_eq(e, sla_entry(64 * 10, 64 * 20, 100, 10, 0, 1), "SLA active 2 after the second swap");
    tbl_read(0, 2, e);
    check_eq(e, sla_entry(64 * 10, 64 * 20, 100, 10, 0, 1), "SLA shadow 2 after the second swap");
  endtask

  task automatic test_table_ports();
    int lat;
    phase = "table ports";
    // DBA port: fixed latency 3
    for (int k = 0; k < 8; k++) begin
      @(negedge clk);
      dba_sla_rd_en   = 1'b1;
      dba_sla_rd_addr = 10'(k % 6);
      dba_onu_rd_en   = 1'b1;
      dba_onu_rd_addr = 8'(k % 2);
      @(negedge clk);
      dba_sla_rd_en = 1'b0;
      dba_onu_rd_en = 1'b0;
      @(negedge clk);
      check_eq(sla_rd_valid_dba, 0, "SLA DBA valid not at 2 cycles");
      @(negedge clk);
      check_eq(sla_rd_valid_dba, 1, "SLA DBA valid at 3 cycles");
      check_eq(onu_rd_valid_dba, 1, "ONU DBA valid at 3 cycles");
      check_eq(sla_rd_data, (k % 6 < 4) ? sla_entry(640, 1280, 100, 10, 0, 1
               ) : (k % 6 == 4) ? sla_entry(320, 0, 10, 0, 1, 1) : sla_entry(0, 0, 50, 3, 1, 1),
               "SLA DBA data");
      check_eq(onu_rd_data, (k % 2) ? onu_entry(1, 1, 4, 2, 0) : onu_entry(2, 0, 0, 4, 999),
               "ONU DBA data");
    end
    // Report port: waits while the DBA reads, data 3 cycles after its grant
    @(negedge clk);
    dba_sla_rd_en = 1'b1;
    dba_sla_rd_addr = 10'd0;
    rpt_sla_rd_en = 1'b1;
    rpt_sla_rd_addr = 10'd4;
    range_onu_rd_en = 1'b1;
    range_onu_rd_addr = 8'd1;
    dba_onu_rd_en = 1'b1;
    dba_onu_rd_addr = 8'd0;
    repeat (5) begin
      @(negedge clk);
      check_eq(rpt_sla_rd_gnt, 0, "no report grant while the DBA reads");
      check_eq(range_onu_rd_gnt, 0, "no range grant while the DBA reads");
    end
    dba_sla_rd_en = 1'b0;
    dba_onu_rd_en = 1'b0;
    #0.1;
    check_eq(rpt_sla_rd_gnt, 1, "report grant when the DBA is idle");
    check_eq(range_onu_rd_gnt, 1, "range grant when the DBA is idle");
    @(negedge clk);
    rpt_sla_rd_en = 1'b0;
    range_onu_rd_en = 1'b0;
    lat = 1;
    while (!sla_rd_valid_rpt && lat < 10) begin
      @(negedge clk);
      lat++;
    end
    check_eq(lat, 3, "report data 3 cycles after the grant");
    check_eq(onu_rd_valid_range, 1, "range data with the report data");
    check_eq(sla_rd_data, sla_entry(320, 0, 10, 0, 1, 1), "report data");
    check_eq(onu_rd_data, onu_entry(1, 1, 4, 2, 0), "range data");
  endtask

  task automatic test_shadow_pending();
    phase = "shadow write while pending";
    wr(R_FLAGS, 32'hFFFF);
    wr(R_CTRL, 32'd1);
    wr_resp(R_CUTOFF, 32'd45000, SLVERR);
    wr_resp(R_PROF, 32'h1111_1111, SLVERR);
    wr_resp(R_PIN + 12'h4, 32'h1, SLVERR);
    tbl_write(0, 9, 128'h77, SLVERR);
    tbl_write(1, 9, 128'h77, SLVERR);
    wr_resp(R_IRQ_EN, 32'd0, OKAY);
    rd(R_FLAGS, value);
    check(value[`PK_FL_SHADOW_WR], "SHADOW_WR flag");
    rd_check(R_CUTOFF, 32'd40000);
    tbl_read(0, 9, entry);
    check_eq(entry, 0, "SLA shadow not written while pending");
    clk_cycles(12000);
    sf_pulse();
    begin
      int t;
      t = 0;
      do begin
        rd(R_CTRL, value);
        t++;
      end while (value[0] && t < 400);
    end
    wr_resp(R_CUTOFF, 32'd40000, OKAY);
  endtask

  task automatic restore_baseline_globals();
    wr(R_CUTOFF, 32'd40000);
    wr(R_DEADLINE, 32'd52000);
    wr(R_T_EQ, 32'd20000);
    wr(R_TX_LATENCY, 32'd1000);
    wr(R_POLL, 32'h0010_0404);
  endtask

  task automatic span_commit(input int cutoff, input int deadline, input bit admitted);
    phase = $sformatf("TIMELINE span, CUTOFF %0d DEADLINE %0d", cutoff, deadline);
    wr(R_CUTOFF, 32'(cutoff));
    wr(R_DEADLINE, 32'(deadline));
    if (admitted) begin
      commit_pass();
      check_eq(cfg_cutoff, 128'(cutoff), "active cutoff");
      check_eq(cfg_deadline, 128'(deadline), "active deadline");
    end else commit_refused(7, 0);
  endtask

  task automatic test_refusals();
    phase = "refusal MODE";
    tbl_write(1, 7, onu_entry(3, 0, 0, 0, 0), OKAY);
    commit_refused(10, 7);
    phase = "refusal MODE before ALLOC_RANGE";
    tbl_write(1, 9, onu_entry(2, 0, 1020, 5, 0), OKAY);
    commit_refused(10, 7);
    tbl_write(1, 7, 0, OKAY);

    phase = "refusal ALLOC_RANGE end";
    commit_refused(1, 9);
    tbl_write(1, 9, onu_entry(2, 0, 100, 17, 0), OKAY);
    phase = "refusal ALLOC_RANGE count";
    commit_refused(1, 9);
    tbl_write(1, 9, 0, OKAY);
    phase = "refusal ALLOC_RANGE overlap";
    tbl_write(1, 2, onu_entry(2, 0, 2, 3, 0), OKAY);
    commit_refused(1, 0);
    phase = "refusal ALLOC_RANGE same FIRST";
    tbl_write(1, 2, onu_entry(2, 0, 0, 1, 0), OKAY);
    commit_refused(1, 0);
    tbl_write(1, 2, 0, OKAY);
    // ONU 6 holds 40 to 55 with ONU 8 inside it at 42 and ONU 3 at 50, so ONU 3 is the lowest failing.
    phase = "refusal ALLOC_RANGE nested blocks";
    tbl_write(1, 6, onu_entry(2, 0, 40, 16, 0), OKAY);
    tbl_write(1, 8, onu_entry(1, 0, 42, 2, 0), OKAY);
    tbl_write(1, 3, onu_entry(2, 0, 50, 2, 0), OKAY);
    commit_refused(1, 3);
    phase = "refusal ALLOC_RANGE same FIRST, higher ONUs";
    tbl_write(1, 3, 0, OKAY);
    tbl_write(1, 8, onu_entry(1, 0, 40, 2, 0), OKAY);
    commit_refused(1, 6);
    tbl_write(1, 6, 0, OKAY);
    tbl_write(1, 8, 0, OKAY);

    phase = "refusal ALLOC_ONU";
    tbl_write(0, 10, sla_entry(0, 64, 10, 1, 0, 1), OKAY);
    commit_refused(2, 10);
    tbl_write(0, 10, sla_entry(0, 64, 10, 1, 3, 1), OKAY);
    commit_refused(2, 10);
    tbl_write(0, 10, 0, OKAY);
    tbl_write(1, 3, onu_entry(0, 0, 6, 2, 0), OKAY);
    tbl_write(0, 6, sla_entry(0, 64, 10, 1, 3, 1), OKAY);
    phase = "refusal ALLOC_ONU disabled ONU";
    commit_refused(2, 6);
    tbl_write(0, 6, 0, OKAY);
    tbl_write(1, 3, 0, OKAY);

    phase = "refusal RATE";
    tbl_write(0, 2, sla_entry(64 * 50, 64 * 50 + 1, 100, 10, 0, 1), OKAY);
    commit_refused(3, 2);
    phase = "RATE boundary passes";
    tbl_write(0, 2, sla_entry(64 * 50, 64 * 50, 100, 10, 0, 1), OKAY);
    commit_pass_meeting(1);

    phase = "refusal PROFILE overhead";
    wr(R_PROF + 12'h10, {8'd70, 8'd1, 8'd1, 8'd1});
    commit_refused(6, 2);
    phase = "refusal PROFILE spread";
    wr(R_PROF + 12'h10, {8'd80, 8'd32, 8'd64, 8'd32});
    // M = 16 + 72 = 88 from profile 1 (G 24, P 48, D 16), and its leads are the smallest.
    wr(R_PROF + 12'h18, {8'd158, 8'd32, 8'd64, 8'd32});
    commit_refused(6, 3);
    wr(R_PROF + 12'h18, {8'd157, 8'd32, 8'd64, 8'd32});
    wr(R_PROF + 12'h1C, {16'd0, 8'd40, 8'd94});
    commit_refused(6, 3);
    wr(R_PROF + 12'h1C, {16'd0, 8'd118, 8'd8});
    commit_refused(6, 3);
    phase = "PROFILE spread of M - 1 passes";
    wr(R_PROF + 12'h1C, {16'd0, 8'd117, 8'd93});
    commit_pass();
    wr(R_PROF + 12'h18, {8'd80, 8'd32, 8'd64, 8'd32});
    wr(R_PROF + 12'h1C, {16'd0, 8'd40, 8'd8});

    phase = "refusal MONITOR window close";
    wr(R_PROF + 12'h4, {16'd0, 8'd39, 8'd8});
    commit_refused(12, 0);
    wr(R_PROF + 12'h4, {16'd0, 8'd40, 8'd8});
    phase = "refusal MONITOR list";
    // Leads alike in all four profiles, M = 2 + 8 = 10 from profile 2 (G 2, P 6, D 2),
    // and 8 + 40 + 400 = 448 words held against 40 x 11.
    wr(R_PROF + 12'hC, {16'd0, 8'd40, 8'd8});
    wr(R_PROF + 12'h8, {8'd80, 8'd16, 8'd48, 8'd24});
    wr(R_PROF + 12'h10, {8'd80, 8'd2, 8'd6, 8'd2});
    commit_refused(12, 0);
    phase = "MONITOR list bound passes";
    wr(R_PROF + 12'h10, {8'd80, 8'd3, 8'd6, 8'd2});
    commit_pass();
    phase = "refusal MONITOR look-ahead";
    // M = 11, so 169 - 8 + 32 = 193 words against 16 x 12
    for (int p = 0; p < 4; p++) wr(R_PROF + 12'(8 * p), {8'd169, 8'd32, 8'd64, 8'd32});
    wr(R_PROF + 12'h8, {8'd169, 8'd16, 8'd48, 8'd24});
    wr(R_PROF + 12'h10, {8'd169, 8'd3, 8'd6, 8'd2});
    commit_refused(12, 0);
    phase = "MONITOR look-ahead bound passes";
    for (int p = 0; p < 4; p++) wr(R_PROF + 12'(8 * p), {8'd168, 8'd32, 8'd64, 8'd32});
    wr(R_PROF + 12'h8, {8'd168, 8'd16, 8'd48, 8'd24});
    wr(R_PROF + 12'h10, {8'd168, 8'd3, 8'd6, 8'd2});
    commit_pass();
    for (int p = 0; p < 4; p++) wr(R_PROF + 12'(8 * p), {8'd80, 8'd32, 8'd64, 8'd32});
    wr(R_PROF + 12'h8, {8'd70, 8'd16, 8'd48, 8'd24});
    wr(R_PROF + 12'hC, {16'd0, 8'd30, 8'd6});

    phase = "refusal PIN_FRAME";
    wr(R_PIN + 12'(8 * 3), {1'b1, 14'd0, 17'd99900});
    wr(R_PIN + 12'(8 * 3 + 4), {2'd0, 10'd1, 3'd0, 17'd100});
    commit_refused(5, 3);
    phase = "refusal PIN_FRAME disabled allocation";
    wr(R_PIN + 12'(8 * 3), {1'b1, 14'd0, 17'd1000});
    wr(R_PIN + 12'(8 * 3 + 4), {2'd0, 10'd40, 3'd0, 17'd100});
    commit_refused(5, 3);
    phase = "refusal PIN_OVERLAP";
    wr(R_PIN + 12'(8 * 3 + 4), {2'd0, 10'd1, 3'd0, 17'd100});
    wr(R_PIN + 12'(8 * 5), {1'b1, 14'd0, 17'd500});
    wr(R_PIN + 12'(8 * 5 + 4), {2'd0, 10'd4, 3'd0, 17'd10});
    wr(R_PIN + 12'(8 * 1), {1'b1, 14'd0, 17'd1227});
    wr(R_PIN + 12'(8 * 1 + 4), {2'd0, 10'd0, 3'd0, 17'd10});
    commit_refused(4, 1);
    phase = "pinned slots touching pass";
    wr(R_PIN + 12'(8 * 1), {1'b1, 14'd0, 17'd1228});
    commit_pass();
    check_eq(cfg_pin_count, 3, "pinned count");
    check_eq(cfg_pin_order[14:0], {5'd1, 5'd3, 5'd5}, "pinned order by OFFSET");
    check_eq({cfg_pin_onu[5*8+:8], cfg_pin_onu[3*8+:8], cfg_pin_onu[1*8+:8]}, {8'd1, 8'd0, 8'd0},
             "ONU of each pinned slot");
    check_eq({cfg_pin_prof[5*2+:2], cfg_pin_prof[3*2+:2], cfg_pin_prof[1*2+:2]}, {2'd1, 2'd0, 2'd0},
             "profile of each pinned slot");
    check_eq(cfg_pinned[3*64+:64], {2'd0, 10'd1, 3'd0, 17'd100, 1'b1, 14'd0, 17'd1000},
             "active pinned slot 3");
    for (int s = 0; s < 12; s++) wr(R_PIN + 12'(4 * s), 32'd0);

    phase = "refusal TIMELINE span";
    wr(R_DEADLINE, 32'd45999);
    commit_refused(7, 0);
    phase = "refusal TIMELINE deadline";
    wr(R_CUTOFF, 32'd50000);
    wr(R_DEADLINE, 32'd64001);
    commit_refused(7, 0);
    phase = "refusal TIMELINE abort lead low";
    wr(R_DEADLINE, 32'd60000);
    wr(R_T_EQ, 32'd1000);
    wr(R_TX_LATENCY, 32'd279);
    commit_refused(7, 0);
    phase = "refusal TIMELINE abort lead high";
    // 200,000 - 1.5 x 60,000 - 1 = 109,999
    wr(R_T_EQ, 32'd100000);
    wr(R_TX_LATENCY, 32'd10000);
    commit_refused(7, 0);
    phase = "TIMELINE bounds pass";
    wr(R_TX_LATENCY, 32'd9999);
    commit_pass();
    check_eq(cfg_abort_lead, 109999, "active abort lead at its bound");
    restore_baseline_globals();

    // The swap frame takes its cutoff at frame cycle 2,048 at the earliest, so a lower CUTOFF
    // counts as 2,048 in the span.
    span_commit(0, 8047, 0);
    span_commit(2047, 8047, 0);
    span_commit(2048, 8047, 0);
    span_commit(0, 1000, 0);
    span_commit(0, 8048, 1);
    span_commit(3000, 8999, 0);
    span_commit(3000, 9000, 1);
    restore_baseline_globals();

    phase = "refusal ADMISSION";
    // 4 x 26,000 words of rate alone exceed the frame
    for (int a = 0; a < 4; a++)
      tbl_write(0, a, sla_entry(64 * 13000, 64 * 13000, 30000, 1, 0, 1), OKAY);
    commit_refused(8, 0);
    phase = "ADMISSION boundary";
    // 4 x 24,768 + 5 + 128 + 88 (overheads of ONUs 0 and 1) + 128 (one split reserve)
    //   + 4 x (16 + 128) = 99,997 before QW_ALLOW
    for (int a = 0; a < 4; a++) begin
      tbl_write(0, a, sla_entry(64 * 12384, 64 * 12384, 30000, 1, 0, 1), OKAY);
    end
    // ONU 1 leaves MODE 1 here, because no ranging window fits in 3 words
    tbl_write(1, 1, onu_entry(2, 1, 4, 2, 0), OKAY);
    wr(R_QW_ALLOW, 32'd4);
    commit_refused(8, 0);
    wr(R_QW_ALLOW, 32'd3);
    commit_pass();
    tbl_write(1, 1, onu_entry(1, 1, 4, 2, 0), OKAY);
    wr(R_QW_ALLOW, 32'd137);
    for (int a = 0; a < 4; a++) tbl_write(0, a, sla_entry(64 * 10, 64 * 20, 100, 10, 0, 1), OKAY);

    phase = "refusal RECORDS";
    // 5 rated entries + 252 more + 1 + POLL_LIMIT of 255 give 513
    wr(R_POLL, 32'h0000_FF04);
    for (int o = 0; o < 16; o++) begin
      tbl_write(1, 16 + o, onu_entry(1, 0, 64 + 16 * o, 16, 0), OKAY);
      for (int a = 0; a < 16; a++) begin
        if (16 * o + a < 252) tbl_write(0, 64 + 16 * o + a, sla_entry(1, 0, 1, 0, 16 + o, 1), OKAY);
      end
    end
    commit_refused(9, 0);
    phase = "RECORDS boundary passes, DBA reads during copy-back";
    wr(R_POLL, 32'h0000_FE04);
    dba_noise = 1'b1;
    commit_pass();
    dba_noise = 1'b0;
    @(negedge clk);
    dba_sla_rd_en = 1'b0;
    dba_onu_rd_en = 1'b0;
    for (int k = 0; k < 12; k++) begin
      int a;
      logic [127:0] e;
      a = (k == 0) ? 64 : (k == 1) ? 315 : $urandom_range(60, 320);
      tbl_read(2, a, e);
      tbl_read(0, a, entry);
      check_eq(entry, e, $sformatf("SLA shadow %0d equals active after copy-back", a));
      check_eq(e, (a >= 64 && a - 64 < 252) ? sla_entry(1, 0, 1, 0, 16 + (a - 64) / 16, 1) : 128'd0,
               $sformatf("SLA active %0d", a));
    end
    for (int o = 14; o < 34; o += 3) begin
      logic [127:0] e;
      tbl_read(3, o, e);
      tbl_read(1, o, entry);
      check_eq(entry, e, $sformatf("ONU shadow %0d equals active after copy-back", o));
      check_eq(e, (o >= 16 && o < 32) ? onu_entry(1, 0, 64 + 16 * (o - 16), 16, 0) : 128'd0,
               $sformatf("ONU active %0d", o));
    end

    // ONU 1 is the lowest of the ONUs in MODE 1. With EQD_MAX 3,200 (EW 100), RESP_TIME 200 and
    // B 136 a ranging window takes L = 436 words.
    phase = "refusal RANGE_FIT with QW_ALLOW 0";
    wr(R_QW_ALLOW, 32'd0);
    commit_refused(11, 1);
    phase = "refusal RANGE_FIT over twice QW_ALLOW";
    wr(R_EQD_MAX, 32'd3200);
    wr(R_RESP_TIME, 32'd200);
    wr(R_QW_ALLOW, 32'd217);
    commit_refused(11, 1);
    phase = "refusal RANGE_FIT grant across the frame end";
    // QW_ALLOW between EW and EW + B, and L - EW = 336 over it
    wr(R_QW_ALLOW, 32'd235);
    commit_refused(11, 1);
    phase = "RANGE_FIT two parts, grant at the frame end";
    wr(R_QW_ALLOW, 32'd236);
    commit_pass();
    phase = "RANGE_FIT one part";
    wr(R_QW_ALLOW, 32'd436);
    commit_pass();
    phase = "refusal RANGE_FIT one word short";
    wr(R_EQD_MAX, 32'd32);
    wr(R_RESP_TIME, 32'd0);
    wr(R_QW_ALLOW, 32'd68);
    commit_refused(11, 1);
    wr(R_QW_ALLOW, 32'd137);
    commit_pass();
  endtask

  task automatic clk_reset_pulse(input int cycles);
    @(negedge clk);
    rst = 1'b1;
    clk_cycles(cycles);
    @(negedge clk);
    rst = 1'b0;
    wait_ready();
  endtask

  // START MAP
  // Blocks sharing a FIRST, in consecutive ONUs and one apart, refuse with the lowest ONU.
  task automatic test_check_map();
    phase = "same FIRST in three consecutive ONUs";
    clk_reset_pulse(10);
    for (int o = 100; o < 103; o++) tbl_write(1, o, onu_entry(2, 0, 700, 2, 0), OKAY);
    commit_refused(1, 100);
    phase = "same FIRST in the next two ONUs";
    tbl_write(1, 100, onu_entry(2, 0, 710, 2, 0), OKAY);
    commit_refused(1, 101);
    phase = "same FIRST two ONUs apart";
    tbl_write(1, 100, onu_entry(2, 0, 700, 2, 0), OKAY);
    tbl_write(1, 101, onu_entry(1, 0, 702, 2, 0), OKAY);
    commit_refused(1, 100);
    phase = "same FIRST with a disabled ONU between";
    tbl_write(1, 101, onu_entry(0, 0, 700, 2, 0), OKAY);
    commit_refused(1, 100);

    for (int o = 100; o < 103; o++) tbl_write(1, o, 0, OKAY);

    // ONU 5 starts where the shorter block of FIRST 300 ends but inside the longer one.
    phase = "block inside the longer of two at one FIRST";
    tbl_write(1, 112, onu_entry(1, 0, 300, 10, 0), OKAY);
    tbl_write(1, 108, onu_entry(2, 0, 300, 3, 0), OKAY);
    tbl_write(1, 5, onu_entry(2, 0, 303, 2, 0), OKAY);
    commit_refused(1, 5);
    tbl_write(1, 112, 0, OKAY);
    tbl_write(1, 108, 0, OKAY);
    tbl_write(1, 5, 0, OKAY);

    // The longest of three consecutive ONUs comes last, through the forwarded writes.
    phase = "longest of three at one FIRST written last";
    tbl_write(1, 120, onu_entry(2, 0, 400, 2, 0), OKAY);
    tbl_write(1, 121, onu_entry(2, 0, 400, 2, 0), OKAY);
    tbl_write(1, 122, onu_entry(2, 0, 400, 6, 0), OKAY);
    tbl_write(1, 110, onu_entry(2, 0, 405, 1, 0), OKAY);
    commit_refused(1, 110);
    phase = "equal longest counts at one FIRST";
    tbl_write(1, 120, onu_entry(2, 0, 400, 6, 0), OKAY);
    tbl_write(1, 121, onu_entry(2, 0, 400, 6, 0), OKAY);
    tbl_write(1, 122, onu_entry(2, 0, 400, 2, 0), OKAY);
    commit_refused(1, 110);
    phase = "lowest at one FIRST below a nested block";
    tbl_write(1, 110, onu_entry(2, 0, 405, 1, 0), OKAY);
    tbl_write(1, 120, onu_entry(2, 0, 400, 2, 0), OKAY);
    tbl_write(1, 121, onu_entry(2, 0, 400, 6, 0), OKAY);
    tbl_write(1, 122, 0, OKAY);
    tbl_write(1, 125, onu_entry(2, 0, 402, 1, 0), OKAY);
    commit_refused(1, 110);
    tbl_write(1, 110, 0, OKAY);
    commit_refused(1, 120);
    for (int o = 120; o < 126; o++) tbl_write(1, o, 0, OKAY);

    // Each block of the chain overlaps only its neighbours.
    phase = "chain of three blocks";
    tbl_write(1, 50, onu_entry(2, 0, 500, 4, 0), OKAY);
    tbl_write(1, 40, onu_entry(2, 0, 503, 4, 0), OKAY);
    tbl_write(1, 30, onu_entry(2, 0, 506, 2, 0), OKAY);
    commit_refused(1, 30);
    tbl_write(1, 50, 0, OKAY);
    tbl_write(1, 40, 0, OKAY);
    tbl_write(1, 30, 0, OKAY);

    // A block of COUNT 0 holds no allocation, so it overlaps nothing at its FIRST.
    phase = "empty block at a shared FIRST";
    tbl_write(1, 7, onu_entry(2, 0, 800, 0, 0), OKAY);
    tbl_write(1, 9, onu_entry(2, 0, 800, 2, 0), OKAY);
    tbl_write(1, 20, onu_entry(2, 0, 801, 1, 0), OKAY);
    commit_refused(1, 9);
    tbl_write(1, 7, 0, OKAY);
    tbl_write(1, 9, 0, OKAY);
    tbl_write(1, 20, 0, OKAY);

    // An entry left from the checks above would overlap ONU 103's block and refuse it.
    phase = "start map clean for the next check";
    tbl_write(1, 103, onu_entry(2, 0, 696, 8, 0), OKAY);
    commit_pass();
    tbl_write(1, 103, 0, OKAY);
    commit_pass();
  endtask

  // A reset in the SLA pass leaves the map entries it has not yet cleared. The sweep after the
  // reset must remove them before the next check.
  task automatic test_check_reset_sweep();
    phase = "clk reset in the SLA pass of the check";
    clk_reset_pulse(10);
    tbl_write(1, 100, onu_entry(2, 0, 900, 2, 0), OKAY);
    wr(R_CTRL, 32'd1);
    @(posedge clk iff (dut.u_config.u_check.sla_rd_en && dut.u_config.u_check.sla_rd_addr == 10'd100));
    clk_reset_pulse(10);
    rd_check(R_CTRL, 32'd0);

    phase = "commit after a reset in the SLA pass";
    tbl_write(1, 101, onu_entry(2, 0, 896, 8, 0), OKAY);
    commit_pass();
  endtask

  // PINNED ORDER
  // Enabled slots apart in random order, disabled ones on a few shared offsets. The expected order
  // is sorted here by enable, OFFSET and slot.
  task automatic test_check_pin_order();
    int offset[32];
    bit en[32];
    int order[$];
    int ends[32];
    int pos[32];
    int spot[$];
    int n;
    int victim;
    int ovh0;
    logic [31:0] p0;

    phase = "pinned order of 32 slots";
    clk_reset_pulse(10);
    tbl_write(1, 0, onu_entry(2, 0, 0, 4, 0), OKAY);
    for (int a = 0; a < 4; a++) tbl_write(0, a, sla_entry(0, 0, 10, 1, 0, 1), OKAY);
    rd(R_PROF, p0);
    ovh0 = p0[7:0] + p0[15:8] + p0[23:16];
    for (int k = 0; k < 24; k++) spot.push_back(k);
    spot.shuffle();
    n = 0;
    for (int s = 0; s < 32; s++) begin
      en[s] = (s % 3 != 1);
      if (en[s]) begin
        offset[s] = 2000 + 4000 * spot[n] + $urandom_range(0, 100);
        n++;
      end else begin
        offset[s] = 2000 + 4000 * $urandom_range(0, 3);
      end
      ends[s] = offset[s] + ovh0 + 50;
      wr(R_PIN + 12'(8 * s), {en[s], 14'd0, 17'(offset[s])});
      wr(R_PIN + 12'(8 * s + 4), {2'd0, 10'(s % 4), 3'd0, 17'd50});
    end
    for (int s = 0; s < 32; s++) order.push_back(s);
    order.sort() with (int'(!en[item]) * 64'd1_000_000_000 + offset[item] * 64 + item);
    foreach (order[k]) pos[order[k]] = k;
    commit_pass();
    check_eq(cfg_pin_count, n, "pinned count of 32 slots");
    for (int k = 0; k < 32; k++)
      check_eq(cfg_pin_order[5*k+:5], order[k], $sformatf("pinned order position %0d", k));

    // Move one enabled slot back into the burst ahead of it, then do the same at the last one.
    phase  = "refusal PIN_OVERLAP in the middle of 21 slots";
    victim = order[12];
    wr(R_PIN + 12'(8 * victim), {1'b1, 14'd0, 17'(ends[order[11]] - 1)});
    commit_refused(4, victim);
    wr(R_PIN + 12'(8 * victim), {1'b1, 14'd0, 17'(ends[order[11]])});
    commit_pass();
    phase  = "refusal PIN_OVERLAP at the last enabled slot";
    victim = order[n-1];
    wr(R_PIN + 12'(8 * victim), {1'b1, 14'd0, 17'(ends[order[n-2]] - 1)});
    commit_refused(4, victim);
    for (int s = 0; s < 64; s++) wr(R_PIN + 12'(4 * s), 32'd0);
  endtask

  // Reset of the clk side during the check and during copy-back leaves no commit behind.
  task automatic test_reset_mid_commit();
    phase = "clk reset during the check";
    wr(R_CTRL, 32'd1);
    clk_cycles(300);
    clk_reset_pulse(10);
    rd_check(R_CTRL, 32'd0);
    rd_check(R_STATUS, 32'h0000_0002);
    sf_pulse();
    clk_cycles(4);
    rd_check(R_CTRL, 32'd0);
    rd_check(R_FLAGS, 32'd0);

    phase = "clk reset during copy-back";
    tbl_write(1, 0, onu_entry(2, 0, 0, 4, 77), OKAY);
    tbl_write(0, 1, sla_entry(64, 64, 10, 1, 0, 1), OKAY);
    wr(R_CTRL, 32'd1);
    clk_cycles(12000);
    sf_pulse();
    clk_cycles(200);
    clk_reset_pulse(10);
    rd_check(R_CTRL, 32'd0);
    rd_check(R_STATUS, 32'h0000_0002);
    check_eq(cfg_onu_changed, 0, "cfg_onu_changed cleared by reset");
    tbl_read(3, 0, entry);
    check_eq(entry, 0, "ONU active cleared by reset");
    tbl_read(0, 1, entry);
    check_eq(entry, 0, "SLA shadow cleared by reset");

    phase = "commit after reset";
    tbl_write(1, 0, onu_entry(2, 0, 0, 4, 77), OKAY);
    tbl_write(0, 1, sla_entry(64, 64, 10, 1, 0, 1), OKAY);
    commit_pass();
    check_eq(cfg_onu_changed[0], 1, "ONU 0 changed after reset");
    tbl_read(2, 1, entry);
    check_eq(entry, sla_entry(64, 64, 10, 1, 0, 1), "SLA active 1 after reset and commit");
    tbl_read(1, 0, entry);
    check_eq(entry, onu_entry(2, 0, 0, 4, 77), "ONU shadow 0 after copy-back");
  endtask

  // Reset of the clk side alone with an access in flight.
  task automatic test_clk_reset();
    logic [31:0] data;
    phase = "clk reset";
    wr(R_IRQ_EN, 32'h55);
    dbg_hold = 1'b1;
    fork
      begin
        axi_write(R_TBL_CMD, {1'b0, 12'd0, 3'd4, 6'd0, 10'd3}, 4'hF, 0, resp);
        check_eq(resp, SLVERR, "access in flight across a clk reset");
      end
      begin
        clk_cycles(200);
        @(negedge clk);
        rst = 1'b1;
        clk_cycles(30);
        dbg_hold = 1'b0;
        @(negedge clk);
        rst = 1'b0;
        check_eq(sys_ready, 0, "sys_ready low during the sweep");
      end
    join
    // First access right after reset: waits for the sweep, then sees reset values
    fork
      begin
        axi_read(R_IRQ_EN, data, resp);
        check_eq(resp, OKAY, "first access after the sweep");
        check_eq(data, 0, "IRQ_EN back to its reset value");
      end
      begin
        while (!sys_ready) begin
          @(negedge aclk);
          check(!arready && !awready && !wready, "no AXI ready before the sweep ends");
        end
      end
    join

    // A read issued in the first cycle after reset ends, with a write still in flight
    wr(R_IRQ_EN, 32'h66);
    dbg_hold = 1'b1;
    fork
      begin
        axi_write(R_TBL_CMD, {1'b0, 12'd0, 3'd4, 6'd0, 10'd5}, 4'hF, 0, resp);
        check_eq(resp, SLVERR, "write in flight across a clk reset");
      end
      begin
        clk_cycles(100);
        @(negedge clk);
        rst = 1'b1;
        clk_cycles(8);
        dbg_hold = 1'b0;
        @(negedge clk);
        rst = 1'b0;
        axi_read(R_IRQ_EN, data, resp);
        check_eq(resp, OKAY, "read issued as reset ends");
        check_eq(data, 0, "read issued as reset ends sees the reset value");
        check(sys_ready, "read answered only after the sweep");
      end
    join
    rd_check(R_ID, 32'h504B_4442);
    rd_check(R_STATUS, 32'h0000_0002);
    tbl_read(2, 0, entry);
    check_eq(entry, 0, "active SLA cleared by the sweep");
    tbl_read(0, 3, entry);
    check_eq(entry, 0, "shadow SLA cleared by the sweep");
    rd_check(R_CUTOFF, 32'd50000);
    check_eq(cfg_cutoff, 50000, "active cutoff back to reset");
  endtask

  // Reset of the AXI side alone with an access in flight: no stale acknowledge.
  task automatic test_axi_reset();
    logic [31:0] data;
    int dbg_before;
    phase = "AXI reset";
    wr(R_IRQ_EN, 32'h0);
    for (int k = 0; k < 3; k++) begin
      dbg_hold   = 1'b1;
      dbg_before = dbg_reqs;
      @(negedge aclk);
      araddr  = R_TBL_CMD;
      awaddr  = R_TBL_CMD;
      wdata   = {1'b0, 12'd0, 3'd5, 6'd0, 10'(7 + k)};
      wstrb   = 4'hF;
      awvalid = 1'b1;
      wvalid  = 1'b1;
      bready  = 1'b1;
      while (awvalid || wvalid) begin
        bit aw_hs;
        bit w_hs;
        aw_hs = awvalid && awready;
        w_hs  = wvalid && wready;
        @(negedge aclk);
        if (aw_hs) awvalid = 1'b0;
        if (w_hs) wvalid = 1'b0;
      end
      repeat (10 + 5 * k) @(negedge aclk);
      aresetn = 1'b0;
      repeat (2) @(negedge aclk);
      aresetn = 1'b1;
      bready  = 1'b0;
      if (k == 1) dbg_hold = 1'b0;
      // The first access after the reset must get its own answer
      fork
        begin
          axi_read(R_IRQ_EN, data, resp);
          check_eq(resp, OKAY, "read after an AXI reset");
          check_eq(data, (k == 0) ? 0 : 32'(k + 2), "read after an AXI reset returns its own data");
        end
        begin
          repeat (300) @(negedge aclk);
          dbg_hold = 1'b0;
        end
      join
      wr(R_IRQ_EN, 32'(3 + k));
      rd_check(R_IRQ_EN, 32'(3 + k));
      clk_cycles(200);
      check_eq(dbg_reqs, dbg_before + 1, "the interrupted command ran once");
      rd_check(R_TBL_DATA, 32'(ctx_value(1'b1, 10'(7 + k))));
    end
    wr(R_IRQ_EN, 32'd0);
  endtask

  // PERIPHERY MONITORS
  int disc_now_pulses = 0;
  int disc_pops = 0;

  always @(posedge clk) begin
    if (disc_now) disc_now_pulses <= disc_now_pulses + 1;
    if (disc_log_pop) disc_pops <= disc_pops + 1;
  end

  // STATISTICS RESPONDER
  // Stands in for pk_stat: answers each request after a random delay from its own table.
  logic [47:0] stat_mem          [2][1024];
  logic [ 1:0] last_op;
  logic [ 9:0] last_index;
  logic        last_sel;
  int          stat_requests = 0;

  initial begin
    for (int k = 0; k < 1024; k++) begin
      stat_mem[0][k] = {16'(k + 16'h1000), 32'(k * 32'h0001_0003)};
      stat_mem[1][k] = {16'(k + 16'h8000), 32'(~(k * 32'h0001_0003))};
    end
    forever begin
      @(posedge clk iff stat_req === 1'b1);
      repeat ($urandom_range(0, 4)) @(posedge clk);
      @(negedge clk);
      last_op    = stat_op;
      last_index = stat_index;
      last_sel   = stat_sel;
      stat_requests++;
      stat_rdata = (stat_op == 2'd0) ? stat_mem[stat_sel][stat_index] : 48'hDEAD_BEEF_0BAD;
      if (stat_op == 2'd1) begin
        stat_mem[0][stat_index] = '0;
        stat_mem[1][stat_index] = '0;
      end
      if (stat_op == 2'd2) begin
        for (int k = 0; k < 1024; k++) begin
          stat_mem[0][k] = '0;
          stat_mem[1][k] = '0;
        end
      end
      stat_ack = 1'b1;
      @(negedge clk);
      stat_ack   = 1'b0;
      stat_rdata = '0;
    end
  end

  // Pulses the new event inputs selected by which for one clk cycle.
  task automatic pulse_unit_event(input int which, input logic [6:0] miss);
    @(negedge clk);
    case (which)
      0: ev_ntc_accepted = 1'b1;
      1: ev_ntc_miss = miss;
      2: ev_range_fail = 1'b1;
      3: ev_disc_ovf = 1'b1;
      4: ev_mon_unmatched = 1'b1;
      5: ev_mon_missing = 1'b1;
      6: ev_mon_suspend = 1'b1;
      7: ev_ranged = 1'b1;
      default: ;
    endcase
    @(negedge clk);
    ev_ntc_accepted = 1'b0;
    ev_ntc_miss = '0;
    ev_range_fail = 1'b0;
    ev_disc_ovf = 1'b0;
    ev_mon_unmatched = 1'b0;
    ev_mon_missing = 1'b0;
    ev_mon_suspend = 1'b0;
    ev_ranged = 1'b0;
  endtask

  task automatic clear_all_counters();
    for (int c = 0; c < 16; c++) wr(R_CNT + 12'(4 * c), 32'd0);
    for (int c = 0; c < 16; c++) wr(R_CNT2 + 12'(4 * c), 32'd0);
  endtask

  task automatic test_periphery();
    int prior;
    phase = "new counters and flags";
    wr(R_FLAGS, 32'hFFFF_FFFF);
    clear_all_counters();
    pulse_unit_event(0, 0);
    clk_cycles(10);
    rd_check(R_CNT2 + 12'h00, 32'd1);
    rd_check(R_FLAGS, 32'd0);
    for (int m = 0; m < 7; m++) begin
      pulse_unit_event(1, 7'(1 << m));
      clk_cycles(10);
      rd_check(R_CNT2 + 12'(4 + 4 * m), 32'd1);
      rd_check(R_CNT + 12'h3C, 32'(m + 1));
      rd_check(R_FLAGS, 32'(1) << `PK_FL_NOTICE_MISS);
      wr(R_FLAGS, 32'(1) << `PK_FL_NOTICE_MISS);
    end
    phase = "NOTICE_MISS counts every cause";
    wr(R_CNT + 12'h3C, 32'd0);
    @(negedge clk);
    ev_ntc_miss = 7'b100_0011;
    ev_pin_drop = 1'b1;
    @(negedge clk);
    ev_ntc_miss = '0;
    ev_pin_drop = 1'b0;
    clk_cycles(10);
    rd_check(R_CNT + 12'h3C, 32'd4);
    rd_check(R_CNT2 + 12'h20, 32'd1);
    rd_check(R_CNT2 + 12'h04, 32'd2);
    rd_check(R_CNT2 + 12'h1C, 32'd2);
    wr(R_FLAGS, 32'hFFFF_FFFF);

    phase = "ranging and monitor events";
    range_fail_onu = 8'h5A;
    pulse_unit_event(2, 0);
    range_fail_onu = 8'h00;
    clk_cycles(10);
    rd_check(R_CNT2 + 12'h24, 32'd1);
    rd_check(R_RANGE_ONU, 32'h5A);
    rd_check(R_FLAGS, 32'(1) << `PK_FL_RANGE_FAIL);
    pulse_unit_event(3, 0);
    clk_cycles(10);
    rd_check(R_CNT2 + 12'h28, 32'd1);
    rd_check(R_FLAGS, (32'(1) << `PK_FL_RANGE_FAIL) | (32'(1) << 15));
    wr(R_FLAGS, 32'hFFFF_FFFF);
    pulse_unit_event(7, 0);
    clk_cycles(10);
    rd_check(R_FLAGS, 32'(1) << 16);
    pulse_unit_event(4, 0);
    pulse_unit_event(5, 0);
    pulse_unit_event(5, 0);
    clk_cycles(10);
    rd_check(R_CNT2 + 12'h2C, 32'd1);
    rd_check(R_CNT2 + 12'h30, 32'd2);
    rd_check(R_FLAGS, (32'(1) << 16) | (32'(1) << 17) | (32'(1) << 18));
    mon_suspend_onu   = 8'h33;
    mon_suspend_cause = 2'd2;
    pulse_unit_event(6, 0);
    mon_suspend_onu   = 8'h00;
    mon_suspend_cause = 2'd0;
    clk_cycles(10);
    rd_check(R_CNT2 + 12'h34, 32'd1);
    rd_check(R_MON_ONU, 32'h233);
    rd(R_FLAGS, value);
    check(value[`PK_FL_SUSPEND], "SUSPEND flag");
    wr(R_FLAGS, 32'hFFFF_FFFF);

    phase = "rogue words";
    @(negedge clk);
    ev_rogue = 2'd2;
    repeat (3) @(negedge clk);
    ev_rogue = 2'd1;
    @(negedge clk);
    ev_rogue = 2'd0;
    rogue_frame_count = 32'h1234_5678;
    clk_cycles(10);
    rd_check(R_CNT2 + 12'h38, ROGUE_EN ? 32'd7 : 32'd0);
    rd_check(R_CNT2 + 12'h3C, ROGUE_EN ? 32'h1234_5678 : 32'd0);
    wr(R_CNT2 + 12'h3C, 32'd0);
    rd_check(R_CNT2 + 12'h3C, ROGUE_EN ? 32'h1234_5678 : 32'd0);
    rogue_frame_count = '0;
    rd_check(R_FLAGS, ROGUE_EN ? (32'(1) << `PK_FL_ROGUE) : 32'd0);
    // A clearing write meets two rogue words in one cycle
    fork
      wr(R_CNT2 + 12'h38, 32'd0);
      begin
        @(negedge clk iff dut.hs_take);
        @(negedge clk);
        ev_rogue = 2'd2;
        @(negedge clk);
        ev_rogue = 2'd0;
      end
    join
    clk_cycles(10);
    rd_check(R_CNT2 + 12'h38, ROGUE_EN ? 32'd2 : 32'd0);

    phase = "flag and enable width";
    wr(R_FLAGS, 32'hFFFF_FFFF);
    rd_check(R_FLAGS, 32'd0);
    wr(R_IRQ_EN, 32'hFFFF_FFFF);
    rd_check(R_IRQ_EN, 32'h0007_FFFF);
    wr(R_IRQ_EN, 32'(1) << 18);
    pulse_unit_event(5, 0);
    clk_cycles(20);
    check_eq(irq, 1, "irq from MISS_BURST");
    wr(R_FLAGS, 32'(1) << 18);
    clk_cycles(20);
    check_eq(irq, 0, "irq after MISS_BURST was cleared");
    wr(R_IRQ_EN, 32'd0);
    clear_all_counters();

    phase = "immediate configuration";
    wr(R_DRIFT_WINDOW, 32'hFFFF_0100);
    check_eq(cfg_drift_window, 16'h0100, "cfg_drift_window at once");
    rd_check(R_DRIFT_WINDOW, 32'h0000_0100);
    wr(R_DRIFT_THRESH, 32'hFFFF_FFFF);
    check_eq({cfg_drift_shift, cfg_drift_thresh}, 20'hF_FFFF, "cfg_drift_thresh and shift");
    rd_check(R_DRIFT_THRESH, 32'h000F_FFFF);
    wr(R_MISS_LIMIT, 32'h0000_01FF);
    check_eq(cfg_miss_limit, 8'hFF, "cfg_miss_limit");
    rd_check(R_MISS_LIMIT, 32'h0000_00FF);
    prior = disc_now_pulses;
    wr(R_RANGE_CMD, 32'd0);
    clk_cycles(4);
    check_eq(disc_now_pulses, prior, "no DISC_NOW pulse for a zero write");
    wr(R_RANGE_CMD, 32'd1);
    clk_cycles(4);
    check_eq(disc_now_pulses, prior + 1, "one DISC_NOW pulse");
    rd_check(R_RANGE_CMD, 32'd0);

    phase = "shadowed ranging configuration";
    wr(R_DISC_PERIOD, 32'hFFFF_1234);
    wr(R_DISC_SPREAD, 32'hFFFF_FFFF);
    wr(R_RANGE_RETRY, 32'hFFFF_FFF7);
    rd_check(R_DISC_PERIOD, 32'h1234);
    rd_check(R_DISC_SPREAD, 32'h1_FFFF);
    rd_check(R_RANGE_RETRY, 32'h7);
    check_eq(cfg_disc_period, 0, "cfg_disc_period before the swap");
    check_eq(cfg_disc_spread, 0, "cfg_disc_spread before the swap");
    check_eq(cfg_range_retry, 3, "cfg_range_retry before the swap");
    wr(R_CTRL, 32'd1);
    clk_cycles(12000);
    rd_check(R_CTRL, 32'd1);
    wr_resp(R_DISC_PERIOD, 32'd5, SLVERR);
    wr_resp(R_MISS_LIMIT, 32'd9, OKAY);
    check_eq(cfg_miss_limit, 9, "immediate write during a pending commit");
    rd(R_FLAGS, value);
    check(value[`PK_FL_SHADOW_WR], "SHADOW_WR on a shadowed ranging register");
    sf_pulse();
    clk_cycles(4);
    check_eq(cfg_disc_period, 16'h1234, "cfg_disc_period after the swap");
    check_eq(cfg_disc_spread, 17'h1_FFFF, "cfg_disc_spread after the swap");
    check_eq(cfg_range_retry, 7, "cfg_range_retry after the swap");
    do rd(R_CTRL, value); while (value[0]);
    rd_check(R_DISC_PERIOD, 32'h1234);
    wr(R_FLAGS, 32'hFFFF_FFFF);

    phase = "discovery log";
    prior = disc_pops;
    disc_log_level = 6'd5;
    disc_log_data = 22'h2A_BCDE;
    disc_log_valid = 1'b1;
    rd_check(R_DISC_LEVEL, 32'd5);
    check_eq(disc_pops, prior, "no pop on a level read");
    rd_check(R_DISC_LOG, 32'h802A_BCDE);
    clk_cycles(4);
    check_eq(disc_pops, prior + 1, "one pop per DISC_LOG read");
    disc_log_valid = 1'b0;
    disc_log_level = 6'd0;
    rd_check(R_DISC_LOG, 32'h0000_0000);
    clk_cycles(4);
    check_eq(disc_pops, prior + 1, "no pop from an empty log");
    wr(R_DISC_LOG, 32'hFFFF_FFFF);
    clk_cycles(4);
    check_eq(disc_pops, prior + 1, "no pop from a write");
    disc_log_data = '0;
  endtask

  task automatic test_stat_absent();
    int prior;
    phase = "statistics absent";
    prior = stat_requests;
    @(negedge clk);
    stat_busy = 1'b1;
    wr(R_STAT_INDEX, 32'hFFFF_FFFF);
    rd_check(R_STAT_INDEX, 32'd0);
    rd_check(R_STAT_LO, 32'd0);
    rd_check(R_STAT_HI, 32'd0);
    wr(R_STAT_CLEAR, 32'h8000_0005);
    rd_check(R_STAT_STATUS, 32'd0);
    @(negedge clk);
    stat_busy = 1'b0;
    check_eq(stat_requests, prior, "no statistics request without the unit");
  endtask

  task automatic test_stat_window();
    int prior;
    phase = "statistics window";
    wr(R_STAT_INDEX, 32'hFFFF_FFFF);
    rd_check(R_STAT_INDEX, 32'h0001_03FF);
    for (int k = 0; k < 8; k++) begin
      logic [9:0] idx;
      logic sel;
      logic [47:0] v;
      idx = 10'($urandom);
      sel = 1'($urandom);
      if (k == 0) idx = 10'd1023;
      wr(R_STAT_INDEX, {15'd0, sel, 6'd0, idx});
      v = stat_mem[sel][idx];
      prior = stat_requests;
      rd_check(R_STAT_LO, v[31:0]);
      check_eq(stat_requests, prior + 1, "one request per STAT_LO read");
      check_eq({last_op, last_sel, last_index}, {2'd0, sel, idx}, "read request fields");
      stat_mem[sel][idx] = 48'h0;
      rd_check(R_STAT_HI, {16'd0, v[47:32]});
      check_eq(stat_requests, prior + 1, "STAT_HI makes no request");
    end
    phase = "statistics clear";
    prior = stat_requests;
    wr(R_STAT_CLEAR, 32'h0000_0105);
    check_eq(stat_requests, prior + 1, "one request per STAT_CLEAR write");
    check_eq({last_op, last_index}, {2'd1, 10'h105}, "clear request fields");
    wr(R_STAT_INDEX, 32'h0000_0105);
    rd_check(R_STAT_LO, 32'd0);
    rd_check(R_STAT_HI, 32'd0);
    wr(R_STAT_CLEAR, 32'h8000_0000);
    check_eq(last_op, 2'd2, "clear-all request");
    rd_check(R_STAT_CLEAR, 32'd0);
    @(negedge clk);
    stat_busy = 1'b1;
    rd_check(R_STAT_STATUS, 32'd1);
    @(negedge clk);
    stat_busy = 1'b0;
    rd_check(R_STAT_STATUS, 32'd0);
    prior = stat_requests;
    rd_check(R_STAT_CLEAR, 32'd0);
    wr(R_STAT_HI, 32'hFFFF_FFFF);
    wr(R_STAT_LO, 32'hFFFF_FFFF);
    check_eq(stat_requests, prior, "no request from other window accesses");
    wr(R_STAT_INDEX, 32'd0);
  endtask

  // RESPONSE HELD BY THE MASTER
  // BVALID with BRESP, and RVALID with RRESP and RDATA, stay until their ready is high.
  task automatic test_response_stall();
    logic [31:0] saved;
    logic [31:0] expected;
    logic [31:0] data;
    logic [ 1:0] resp;
    phase = "response stall";
    rd(R_IRQ_EN, saved);

    axi_write(R_IRQ_EN, ~saved, 4'hF, 0, resp, 7);
    check_eq(resp, OKAY, "BRESP of the held write");
    check(!bvalid, "BVALID falls after its handshake");
    rd(R_IRQ_EN, expected);
    check(expected != saved, "held write reached IRQ_EN");

    axi_read(R_IRQ_EN, data, resp, 7);
    check_eq(resp, OKAY, "RRESP of the held read");
    check_eq(data, expected, "RDATA of the held read");
    check(!rvalid, "RVALID falls after its handshake");
    wr(R_IRQ_EN, saved);
  endtask

  // SHADOW WRITES DURING A DBA RUN
  localparam int RUN_CYCLES = 4660;

  int write_cycles[2];  // window cycles of an SLA and an ONU shadow write outside a run

  // Reads the active entry, then writes the shadow entry, keeping the allocation or not.
  task automatic write_in_run(input int table_no, input int index, input int bound,
                              inout int worst);
    logic [127:0] act;
    logic [127:0] e;
    tbl_read(table_no + 2, index, act);
    check(win_denied <= bound, $sformatf(
          "active read of table %0d waits %0d cycles, at most %0d", table_no + 2, win_denied, bound));
    if (win_denied > worst) worst = win_denied;

    e = {$urandom, $urandom, $urandom, $urandom};
    if (table_no == 0 && $urandom_range(0, 1)) begin
      e[`PK_SLA_EN]  = act[`PK_SLA_EN];
      e[`PK_SLA_ONU] = act[`PK_SLA_ONU];
    end
    if (table_no == 1) e[127:64] = '0;
    tbl_write(table_no, index, e, OKAY);
    check(win_denied <= bound, $sformatf(
          "write of table %0d waits %0d cycles, at most %0d", table_no, win_denied, bound));
    check_eq(win_cycles, write_cycles[table_no] + win_denied, "write cycles beyond the wait");
    if (win_denied > worst) worst = win_denied;
    if (table_no == 0) begin
      check_eq(moved_bits[!dut.bank_sel][index],
               !(e[`PK_SLA_EN] && act[`PK_SLA_EN] && (e[`PK_SLA_ONU] == act[`PK_SLA_ONU])),
               $sformatf("moved bit %0d of a write during a run", index));
    end
    tbl_read(table_no, index, entry);
    check_eq(entry, e, $sformatf("shadow entry %0d of table %0d written during a run", index,
                                 table_no));
  endtask

  function automatic int pick_alloc();
    return $urandom_range(0, 1) ? $urandom_range(0, 7) : $urandom_range(0, 1023);
  endfunction

  task automatic test_write_in_run();
    longint start;
    int writes;
    int worst_free;
    int worst_aligned;
    int worst_onu;
    int worst_long;
    phase = "shadow write during a DBA run";
    rd_check(R_CTRL, 32'd0);

    // Outside a run
    dba_noise = 1'b0;
    dba_sla_rd_en = 1'b0;
    dba_onu_rd_en = 1'b0;
    for (int t = 0; t < 2; t++) begin
      tbl_read(t, 9, entry);
      tbl_write(t, 9, entry, OKAY);
      check_eq(win_denied, 0, "no wait outside a run");
      write_cycles[t] = win_cycles;
    end

    // Free-running bursts for the length of a run
    worst_free = 0;
    writes = 0;
    sla_burst = 0;
    onu_burst = 0;
    dba_align = 1'b0;
    dba_press = 1'b1;
    start = cyc;
    while (cyc - start < RUN_CYCLES) begin
      write_in_run(0, pick_alloc(), 16, worst_free);
      writes++;
    end

    // Bursts aligned to each command
    worst_aligned = 0;
    dba_align = 1'b1;
    for (int k = 0; k < 6; k++) write_in_run(0, pick_alloc(), 16, worst_aligned);
    check_eq(worst_aligned, 16, "aligned SLA bursts hold the window for 16 cycles");
    worst_onu = 0;
    for (int k = 0; k < 3; k++) write_in_run(1, $urandom_range(0, 255), 256, worst_onu);
    check_eq(worst_onu, 256, "aligned ONU bursts hold the window for 256 cycles");

    // The run never reads 40 SLA entries in a row. This burst only shows that the wait is
    // counted in full.
    worst_long = 0;
    sla_burst_max = 40;
    write_in_run(0, pick_alloc(), 40, worst_long);
    check_eq(worst_long, 40, "a burst of 40 SLA reads holds the window for 40 cycles");
    sla_burst_max = 16;

    dba_press = 1'b0;
    dba_align = 1'b0;
    dba_sla_rd_en = 1'b0;
    dba_onu_rd_en = 1'b0;
    $display("shadow write during a DBA run: %0d SLA writes in %0d cycles, worst wait %0d cycles",
             writes, RUN_CYCLES, worst_free);
    $display("shadow write during a DBA run: worst wait %0d cycles aligned (SLA), %0d (ONU)",
             worst_aligned, worst_onu);
    $display("shadow write during a DBA run: SLA write %0d cycles, ONU write %0d cycles outside a run",
             write_cycles[0], write_cycles[1]);
  endtask

  // RUN BANK AND BANK HOLD
  // Outside test_bank_hold the run follows the active bank and bank_hold stays low. Inside it both
  // are driven as pk_rpt drives them: the drain start takes the active bank, or the bank of a kept
  // cutoff, and bank_hold is registered from the run in progress and the kept cutoff.
  bit   run_model = 1'b0;
  bit   run_reads = 1'b0;
  bit   run_busy = 1'b0;
  bit   kept_busy = 1'b0;
  logic run_bank_reg = 1'b0;
  logic kept_bank_reg = 1'b0;

  assign run_bank = run_model ? run_bank_reg : cfg_bank;

  always @(posedge clk) begin
    bank_hold <= run_model && !rst && ((run_busy && (run_bank_reg != cfg_bank)) ||
                                       (kept_busy && (kept_bank_reg != cfg_bank)));
  end

  task automatic run_begin();
    @(negedge clk);
    run_bank_reg = kept_busy ? kept_bank_reg : cfg_bank;
    kept_busy = 1'b0;
    run_busy = 1'b1;
    run_reads = 1'b1;
  endtask

  task automatic run_finish();
    @(negedge clk);
    run_reads = 1'b0;
    dba_sla_rd_en = 1'b0;
    dba_onu_rd_en = 1'b0;
    run_busy = 1'b0;
  endtask

  task automatic cutoff_keep();
    @(negedge clk);
    kept_bank_reg = cfg_bank;
    kept_busy = 1'b1;
  endtask

  // TABLE AND REGISTER MODEL
  // Tables by physical bank, and the run registers each bank was committed with.
  typedef struct packed {
    logic [31:0]  poll;
    logic [7:0]   stale;
    logic [255:0] profiles;
    logic [9:0]   ovh_max;
  } run_config_t;

  logic [127:0] sla_model   [2][`PK_NUM_ALLOC];
  logic [ 63:0] onu_model   [2][`PK_NUM_ONU];
  logic         model_bank = 1'b0;
  run_config_t  bank_config [2];
  run_config_t  next_config;
  bit           swap_armed = 1'b0;
  bit           hold_on = 1'b0;
  int           hold_sla_index[$];  // entries written in every configuration
  int           hold_onu_index[$];

  always @(posedge clk) begin
    if (swap_armed && tb_sf_start) begin
      model_bank <= !model_bank;
      bank_config[!model_bank] <= next_config;
    end
  end

  function automatic run_config_t reset_config();
    run_config_t c;
    c.poll     = 32'h0008_1008;
    c.stale    = 8'd64;
    c.profiles = {4{64'h0000_2808_5020_4020}};
    c.ovh_max  = 10'd128;
    return c;
  endfunction

  // Four profiles a few words apart, within the PROFILE and MONITOR rules for every variant
  function automatic run_config_t hold_config(input int variant);
    run_config_t c;
    c.poll = {16'(8 + 8 * variant), 8'(2 + variant), 8'(3 + 2 * variant)};
    c.stale = 8'(40 + 13 * variant);
    c.ovh_max = '0;
    for (int p = 0; p < 4; p++) begin
      int guard;
      int preamble;
      int delim;
      guard = 16 + 4 * variant + p;
      preamble = 40 + 2 * variant;
      delim = 16 + variant;
      c.profiles[64*p+:64] = {
        16'd0, 8'(delim + 8 + variant + p), 8'(6 + variant + p), 8'(60 + variant + p), 8'(delim),
        8'(preamble), 8'(guard)
      };
      if (guard + preamble + delim > int'(c.ovh_max)) c.ovh_max = 10'(guard + preamble + delim);
    end
    return c;
  endfunction

  function automatic int pick_sla();
    if ($urandom_range(0, 3) == 0) return $urandom_range(0, `PK_NUM_ALLOC - 1);
    return hold_sla_index[$urandom_range(0, hold_sla_index.size() - 1)];
  endfunction

  function automatic int pick_onu();
    if ($urandom_range(0, 3) == 0) return $urandom_range(0, `PK_NUM_ONU - 1);
    return hold_onu_index[$urandom_range(0, hold_onu_index.size() - 1)];
  endfunction

  task automatic model_reset();
    for (int a = 0; a < `PK_NUM_ALLOC; a++) begin
      sla_model[0][a] = '0;
      sla_model[1][a] = '0;
    end
    for (int o = 0; o < `PK_NUM_ONU; o++) begin
      onu_model[0][o] = '0;
      onu_model[1][o] = '0;
    end
    model_bank = 1'b0;
    bank_config[0] = reset_config();
    bank_config[1] = reset_config();
    next_config = reset_config();
  endtask

  // Copy-back as the model sees it once CTRL.COMMIT reads 0
  task automatic model_copy_back();
    for (int a = 0; a < `PK_NUM_ALLOC; a++) sla_model[!model_bank][a] = sla_model[model_bank][a];
    for (int o = 0; o < `PK_NUM_ONU; o++) onu_model[!model_bank][o] = onu_model[model_bank][o];
  endtask

  // Disabled SLA entries and ONUs in MODE 0 take no part in the commit check, so their other bits
  // can be random and tell the two banks apart.
  task automatic write_hold_config(input int variant);
    run_config_t c;
    logic [127:0] e;
    foreach (hold_sla_index[k]) begin
      e = {$urandom, $urandom, $urandom, $urandom};
      e[`PK_SLA_EN] = 1'b0;
      tbl_write(0, hold_sla_index[k], e, OKAY);
      sla_model[!model_bank][hold_sla_index[k]] = e;
    end
    foreach (hold_onu_index[k]) begin
      e = {64'd0, $urandom, $urandom};
      e[`PK_ONU_MODE] = `PK_MODE_OFF;
      tbl_write(1, hold_onu_index[k], e, OKAY);
      onu_model[!model_bank][hold_onu_index[k]] = e[63:0];
    end
    c = hold_config(variant);
    wr(R_POLL, c.poll);
    wr(R_STALE, 32'(c.stale));
    for (int p = 0; p < 4; p++) begin
      wr(R_PROF + 12'(8 * p), c.profiles[64*p+:32]);
      wr(R_PROF + 12'(8 * p + 4), c.profiles[64*p+32+:32]);
    end
    next_config = c;
  endtask

  // The check ends within 2,000 cycles of the COMMIT write.
  task automatic hold_commit();
    logic [31:0] data;
    wr(R_FLAGS, 32'hFFFF);
    wr(R_CTRL, 32'd1);
    clk_cycles(2100);
    rd_check(R_CTRL, 32'd1);
    rd(R_FLAGS, data);
    check(!data[`PK_FL_REFUSED], "configuration of the bank hold admitted");
  endtask

  task automatic hold_swap();
    int swaps_before;
    swaps_before = swaps;
    swap_armed = 1'b1;
    sf_pulse();
    swap_armed = 1'b0;
    clk_cycles(2);
    check_eq(swaps, swaps_before + 1, "one swap at the superframe start");
  endtask

  // Polls CTRL.COMMIT until copy-back has ended and returns the cycles it took.
  task automatic hold_copy_end(output int cycles);
    logic [31:0] data;
    longint from;
    int t;
    from = cyc;
    t = 0;
    do begin
      rd(R_CTRL, data);
      t++;
    end while (data[0] && t < 400);
    check_eq(data, 0, "CTRL.COMMIT clears after copy-back");
    cycles = int'(cyc - from);
    model_copy_back();
  endtask

  // DBA RUN READS
  // Reads of both tables while the run is busy. Each read is checked against the model bank that
  // the run took at its cutoff.
  always @(negedge clk) begin
    if (run_reads) begin
      dba_sla_rd_en   = ($urandom_range(0, 3) != 0);
      dba_sla_rd_addr = 10'(pick_sla());
      dba_onu_rd_en   = ($urandom_range(0, 1) != 0);
      dba_onu_rd_addr = 8'(pick_onu());
    end
  end

  logic [127:0] sla_expect[$];
  logic [ 63:0] onu_expect[$];
  int old_reads[2] = '{0, 0};  // SLA and ONU reads of the bank before the swap
  int old_differs[2] = '{0, 0};  // of those, entries that differ in the two banks
  int new_reads[2] = '{0, 0};  // reads of the active bank after a hold
  int swap_reads = 0;  // reads in the swap cycle and the one after it
  int holds_done = 0;

  always @(posedge clk) begin
    if (rst || !hold_on) begin
      sla_expect.delete();
      onu_expect.delete();
    end else begin
      if ((dba_sla_rd_en || dba_onu_rd_en) && ((swap_armed && tb_sf_start) || cfg_swap)) begin
        swap_reads++;
      end
      if (dba_sla_rd_en) begin
        sla_expect.push_back(sla_model[run_bank][dba_sla_rd_addr]);
        if (run_bank != model_bank) begin
          old_reads[0]++;
          if (sla_model[0][dba_sla_rd_addr] != sla_model[1][dba_sla_rd_addr]) old_differs[0]++;
        end else if (holds_done > 0) new_reads[0]++;
      end
      if (dba_onu_rd_en) begin
        onu_expect.push_back(onu_model[run_bank][dba_onu_rd_addr]);
        if (run_bank != model_bank) begin
          old_reads[1]++;
          if (onu_model[0][dba_onu_rd_addr] != onu_model[1][dba_onu_rd_addr]) old_differs[1]++;
        end else if (holds_done > 0) new_reads[1]++;
      end
      if (sla_rd_valid_dba) begin
        if (sla_expect.size() == 0) check(1'b0, "SLA DBA data without a read");
        else check_eq(sla_rd_data, sla_expect.pop_front(), "SLA DBA data of the run's bank");
      end
      if (onu_rd_valid_dba) begin
        if (onu_expect.size() == 0) check(1'b0, "ONU DBA data without a read");
        else check_eq(onu_rd_data, onu_expect.pop_front(), "ONU DBA data of the run's bank");
      end
    end
  end

  // HOLD MONITORS
  wire [1:0] sla_ram_write = {
    dut.u_table.u_sla_bank.g_bank[1].ram_en && dut.u_table.u_sla_bank.g_bank[1].ram_we,
    dut.u_table.u_sla_bank.g_bank[0].ram_en && dut.u_table.u_sla_bank.g_bank[0].ram_we
  };
  wire [1:0] onu_ram_write = {
    dut.u_table.u_onu_bank.g_bank[1].ram_en && dut.u_table.u_onu_bank.g_bank[1].ram_we,
    dut.u_table.u_onu_bank.g_bank[0].ram_en && dut.u_table.u_onu_bank.g_bank[0].ram_we
  };
  wire copy_write = dut.u_table.u_sla_bank.copy_v2_reg || dut.u_table.u_onu_bank.copy_v2_reg;
  wire window_old_wait = (dut.u_table.win_state_reg == 3'd3) &&
      (dut.u_table.win_table_reg[0] ? dut.u_table.u_onu_bank.dba_old : dut.u_table.u_sla_bank.dba_old);

  int hold_cycles = 0;
  int kept_cycles = 0;  // hold cycles with only the kept cutoff on the old bank
  int window_waits = 0;  // cycles a shadow read of the window waits for an old-bank DBA read
  int hold_writes = 0;  // writes into the bank the run reads during the hold
  int hold_idle = 0;  // hold cycles without a pending commit
  int copy_writes = 0;  // copy-back writes after a hold
  int run_values_wrong = 0;
  int prof0_wrong = 0;
  int bank_wrong = 0;
  int run_old_cycles = 0;
  int run_new_cycles = 0;
  int hold_length = 0;
  int short_holds = 0;  // holds of one or two cycles
  bit hold_seen = 1'b0;

  always @(posedge clk) begin
    if (rst) hold_seen <= 1'b0;
    if (hold_on && !rst) begin
      if (bank_hold) begin
        hold_cycles++;
        hold_length++;
        hold_seen <= 1'b1;
        if (!run_busy) kept_cycles++;
        if (sla_ram_write[run_bank_reg] || onu_ram_write[run_bank_reg]) hold_writes++;
        if (!dut.commit_pending) hold_idle++;
      end else begin
        if (hold_length > 0 && hold_length <= 2) short_holds++;
        hold_length = 0;
        if (hold_seen && copy_write) copy_writes++;
      end
      if (window_old_wait) window_waits++;

      if ({run_poll_words, run_poll_limit, run_poll_period} !== bank_config[run_bank].poll ||
          run_stale_frames !== bank_config[run_bank].stale ||
          run_profiles !== bank_config[run_bank].profiles ||
          run_ovh_max !== bank_config[run_bank].ovh_max) begin
        run_values_wrong++;
        if (run_values_wrong <= 5) begin
          $display("ERROR [%s] run values of bank %0d: POLL 0x%0h STALE %0d OVH_MAX %0d at %0t",
                   phase, run_bank, {run_poll_words, run_poll_limit, run_poll_period},
                   run_stale_frames, run_ovh_max, $time);
        end
      end
      if (run_bank != model_bank) run_old_cycles++;
      else run_new_cycles++;
      if (cfg_prof0 !== bank_config[model_bank].profiles[63:0]) prof0_wrong++;
      if (cfg_bank !== model_bank) bank_wrong++;
    end
  end

  // WINDOW DURING THE HOLD
  int window_counts[5] = '{0, 0, 0, 0, 0};  // CTRL, active, shadow reads, refused, ignored COMMIT
  int refused_sla[$];  // entries of refused shadow writes, read back after copy-back
  int refused_onu[$];

  task automatic hold_traffic(input int cycles);
    logic [127:0] e;
    logic [ 31:0] data;
    longint last;
    int index;
    bit refused;
    refused = 1'b0;
    last = cyc + cycles;
    while (cyc < last) begin
      case ($urandom_range(0, 6))
        0: begin
          rd(R_CTRL, data);
          check_eq(data, 1, "CTRL.COMMIT during the bank hold");
          rd(R_STATUS, data);
          check_eq(data[3:2], {model_bank, 1'b1}, "STATUS.BANK and COMMIT pending during the hold");
          window_counts[0]++;
        end
        1: begin
          index = pick_sla();
          tbl_read(2, index, e);
          check_eq(e, sla_model[model_bank][index], $sformatf("SLA active %0d during the hold", index));
          window_counts[1]++;
        end
        2: begin
          index = pick_onu();
          tbl_read(3, index, e);
          check_eq(e, {64'd0, onu_model[model_bank][index]}, $sformatf(
                   "ONU active %0d during the hold", index));
          window_counts[1]++;
        end
        // Copy-back has not begun, so the shadow bank still holds the old active entries.
        3: begin
          index = pick_sla();
          tbl_read(0, index, e);
          check_eq(e, sla_model[!model_bank][index], $sformatf(
                   "SLA shadow %0d before copy-back", index));
          window_counts[2]++;
        end
        4: begin
          index = pick_onu();
          tbl_read(1, index, e);
          check_eq(e, {64'd0, onu_model[!model_bank][index]}, $sformatf(
                   "ONU shadow %0d before copy-back", index));
          window_counts[2]++;
        end
        5: begin
          e = {$urandom, $urandom, $urandom, $urandom};
          if ($urandom_range(0, 1)) begin
            index = pick_sla();
            tbl_write(0, index, e, SLVERR);
            refused_sla.push_back(index);
          end else begin
            index = pick_onu();
            tbl_write(1, index, e, SLVERR);
            refused_onu.push_back(index);
          end
          refused = 1'b1;
          window_counts[3]++;
        end
        default: begin
          case ($urandom_range(0, 2))
            0: wr_resp(R_POLL, $urandom, SLVERR);
            1: wr_resp(R_STALE, $urandom, SLVERR);
            default: wr_resp(R_PROF + 12'(4 * $urandom_range(0, 7)), $urandom, SLVERR);
          endcase
          refused = 1'b1;
          wr_resp(R_CTRL, 32'd1, OKAY);
          window_counts[3]++;
          window_counts[4]++;
        end
      endcase
    end
    if (refused) begin
      rd(R_FLAGS, data);
      check(data[`PK_FL_SHADOW_WR], "SHADOW_WR after a write refused in the hold");
    end
  endtask

  // After copy-back the shadow bank equals the new active bank, and the shadow registers keep
  // the committed values.
  task automatic check_shadow_copy();
    logic [127:0] e;
    int sla_list[$];
    int onu_list[$];
    sla_list = {hold_sla_index, refused_sla};
    onu_list = {hold_onu_index, refused_onu};
    repeat (16) sla_list.push_back($urandom_range(0, `PK_NUM_ALLOC - 1));
    repeat (8) onu_list.push_back($urandom_range(0, `PK_NUM_ONU - 1));
    refused_sla.delete();
    refused_onu.delete();
    foreach (sla_list[k]) begin
      tbl_read(0, sla_list[k], e);
      check_eq(e, sla_model[model_bank][sla_list[k]], $sformatf(
               "SLA shadow %0d after copy-back", sla_list[k]));
    end
    foreach (onu_list[k]) begin
      tbl_read(1, onu_list[k], e);
      check_eq(e, {64'd0, onu_model[model_bank][onu_list[k]]}, $sformatf(
               "ONU shadow %0d after copy-back", onu_list[k]));
    end
    rd_check(R_POLL, bank_config[model_bank].poll);
    rd_check(R_STALE, 32'(bank_config[model_bank].stale));
    for (int p = 0; p < 4; p++) begin
      rd_check(R_PROF + 12'(8 * p), bank_config[model_bank].profiles[64*p+:32]);
      rd_check(R_PROF + 12'(8 * p + 4), bank_config[model_bank].profiles[64*p+32+:32]);
    end
  endtask

  // Ends the run on the old bank, then copy-back must take the whole table after bank_hold falls.
  task automatic hold_release();
    int cycles;
    run_finish();
    @(negedge clk);
    check_eq(bank_hold, 0, "bank_hold falls after the run on the old bank");
    rd_check(R_CTRL, 32'd1);
    hold_copy_end(cycles);
    // Copy-back reads 1,024 SLA entries one per cycle, so a shorter time means it began early.
    check(cycles >= `PK_NUM_ALLOC, $sformatf(
          "copy-back ends %0d cycles after bank_hold falls, not before the whole table", cycles));
    $display("bank hold: CTRL.COMMIT read 0 %0d cycles after bank_hold fell", cycles);
    holds_done++;
    check_shadow_copy();
  endtask

  // A run across the swap reads the tables and registers of its own cutoff until it ends, and
  // copy-back waits for it.
  task automatic test_bank_hold();
    int all[$];
    int cycles;
    phase = "bank hold set-up";
    clk_reset_pulse(10);
    model_reset();
    for (int a = 1; a < `PK_NUM_ALLOC - 1; a++) all.push_back(a);
    all.shuffle();
    hold_sla_index = {0, `PK_NUM_ALLOC - 1};
    for (int k = 0; k < 62; k++) hold_sla_index.push_back(all[k]);
    all.delete();
    for (int o = 1; o < `PK_NUM_ONU - 1; o++) all.push_back(o);
    all.shuffle();
    hold_onu_index = {0, `PK_NUM_ONU - 1};
    for (int k = 0; k < 30; k++) hold_onu_index.push_back(all[k]);
    run_model = 1'b1;
    hold_on = 1'b1;

    write_hold_config(1);
    hold_commit();
    hold_swap();
    hold_copy_end(cycles);

    // The run takes its cutoff in the swap cycle and reads from the swap on.
    phase = "bank hold, run from the swap cycle";
    write_hold_config(2);
    hold_commit();
    fork
      run_begin();
      hold_swap();
    join
    check_eq(bank_hold, 1, "bank_hold while the run reads the old bank");
    hold_traffic(4000);
    hold_release();
    phase = "bank hold, run after the hold";
    run_begin();
    check_eq(run_bank_reg, cfg_bank, "a run after the hold takes the active bank");
    clk_cycles(800);
    run_finish();

    // A run in progress and a kept cutoff both hold the old bank across the swap.
    phase = "bank hold, kept cutoff";
    write_hold_config(3);
    run_begin();
    hold_commit();
    clk_cycles($urandom_range(10, 300));
    cutoff_keep();
    clk_cycles($urandom_range(1, 100));
    hold_swap();
    hold_traffic(1500);
    run_finish();
    clk_cycles(300);
    check_eq(bank_hold, 1, "bank_hold between the run and the kept run");
    rd_check(R_CTRL, 32'd1);
    run_begin();
    check_eq(run_bank_reg, !cfg_bank, "the kept run takes the old bank");
    hold_traffic(1500);
    hold_release();
    phase = "bank hold, run after the kept run";
    run_begin();
    clk_cycles(800);
    run_finish();

    // Runs that end in the swap cycle or one or two cycles after it
    for (int k = 0; k < 3; k++) begin
      phase = $sformatf("bank hold, run ends %0d cycles after the swap", k);
      write_hold_config(5 + k);
      run_begin();
      hold_commit();
      fork
        hold_swap();
        begin
          @(posedge clk iff (swap_armed && tb_sf_start));
          repeat (k) @(posedge clk);
          run_finish();
        end
      join
      hold_copy_end(cycles);
      check_shadow_copy();
      run_begin();
      clk_cycles(200);
      run_finish();
    end

    // A clk reset in the hold leaves no commit or copy-back waiting.
    phase = "bank hold, clk reset in the hold";
    write_hold_config(4);
    hold_commit();
    run_begin();
    clk_cycles(50);
    hold_swap();
    clk_cycles(500);
    @(negedge clk);
    rst = 1'b1;
    run_reads = 1'b0;
    dba_sla_rd_en = 1'b0;
    dba_onu_rd_en = 1'b0;
    run_busy = 1'b0;
    kept_busy = 1'b0;
    run_bank_reg = 1'b0;
    model_reset();
    clk_cycles(10);
    @(negedge clk);
    rst = 1'b0;
    wait_ready();
    rd_check(R_CTRL, 32'd0);
    rd_check(R_STATUS, 32'h0000_0002);
    tbl_read(2, hold_sla_index[2], entry);
    check_eq(entry, 0, "SLA active cleared by the reset in the hold");
    tbl_read(1, hold_onu_index[2], entry);
    check_eq(entry, 0, "ONU shadow cleared by the reset in the hold");
    phase = "bank hold, commit after the reset";
    write_hold_config(1);
    hold_commit();
    hold_swap();
    hold_copy_end(cycles);
    check(cycles < 2 * `PK_NUM_ALLOC, "copy-back without a hold after the reset");
    check_shadow_copy();
    run_begin();
    clk_cycles(800);
    run_finish();
    clk_cycles(10);

    run_model = 1'b0;
    hold_on = 1'b0;
    $display("bank hold: old-bank DBA reads %0d SLA and %0d ONU, %0d and %0d of entries that differ",
             old_reads[0], old_reads[1], old_differs[0], old_differs[1]);
    $display("bank hold: new-bank DBA reads %0d SLA and %0d ONU, %0d reads at the swap", new_reads[0],
             new_reads[1], swap_reads);
    $display("bank hold: %0d hold cycles, %0d with only a kept cutoff, %0d holds of 1 or 2 cycles",
             hold_cycles, kept_cycles, short_holds);
    $display("bank hold: %0d window waits for an old-bank read, %0d copy-back writes after a hold",
             window_waits, copy_writes);
    $display("bank hold: run values %0d cycles old, %0d new", run_old_cycles, run_new_cycles);
    $display("bank hold: window in the hold %0d CTRL, %0d active, %0d shadow reads, %0d refused, %0d COMMIT writes",
             window_counts[0], window_counts[1], window_counts[2], window_counts[3],
             window_counts[4]);
    check_eq(hold_writes, 0, "writes into the run's bank while bank_hold is high");
    check_eq(hold_idle, 0, "hold cycles without a pending commit");
    check_eq(run_values_wrong, 0, "cycles with run values not of the run's bank");
    check_eq(prof0_wrong, 0, "cycles with cfg_prof0 not of the active bank");
    check_eq(bank_wrong, 0, "cycles with cfg_bank not the model bank");
    for (int t = 0; t < 2; t++) begin
      check(old_reads[t] > 0, "DBA reads of the old bank covered");
      check(old_differs[t] > 0, "old-bank reads of entries that differ covered");
      check(new_reads[t] > 0, "new-bank reads after a hold covered");
    end
    check(swap_reads > 0, "DBA reads at the swap covered");
    check(kept_cycles > 0, "hold by a kept cutoff covered");
    check_eq(short_holds, 2, "holds of one and two cycles");
    check(window_waits > 0, "window wait for an old-bank read covered");
    check(copy_writes > 0, "copy-back after a hold covered");
    check(run_old_cycles > 0 && run_new_cycles > 0, "run values of both banks covered");
    foreach (window_counts[k]) check(window_counts[k] > 0, "window access in the hold covered");
  endtask

  // COMMIT CHECK REGISTERS FROM RANDOM INITIAL VALUES
  // The simulation has no X, so a second pk_csr_check_budget on the inputs of the one in the DUT
  // starts from other random values. A register that still carries its initial value differs between
  // the two.
  pk_csr_check_budget u_budget_twin (
      .clk           (clk),
      .rst           (rst),
      .start         (dut.u_config.u_check.u_budget.start),
      .time_step     (dut.u_config.u_check.u_budget.time_step),
      .sum_step      (dut.u_config.u_check.u_budget.sum_step),
      .cutoff        (dut.u_config.u_check.u_budget.cutoff),
      .deadline      (dut.u_config.u_check.u_budget.deadline),
      .t_eq          (dut.u_config.u_check.u_budget.t_eq),
      .tx_latency    (dut.u_config.u_check.u_budget.tx_latency),
      .qw_allow      (dut.u_config.u_check.u_budget.qw_allow),
      .eqd_max       (dut.u_config.u_check.u_budget.eqd_max),
      .resp_time     (dut.u_config.u_check.u_budget.resp_time),
      .poll_limit    (dut.u_config.u_check.u_budget.poll_limit),
      .poll_words    (dut.u_config.u_check.u_budget.poll_words),
      .ranging_ovh   (dut.u_config.u_check.u_budget.ranging_ovh),
      .ovh_max       (dut.u_config.u_check.u_budget.ovh_max),
      .ranging_seen  (dut.u_config.u_check.u_budget.ranging_seen),
      .pin_count     (dut.u_config.u_check.u_budget.pin_count),
      .acc_pin       (dut.u_config.u_check.u_budget.acc_pin),
      .acc_rate      (dut.u_config.u_check.u_budget.acc_rate),
      .acc_ovh       (dut.u_config.u_check.u_budget.acc_ovh),
      .rec_count     (dut.u_config.u_check.u_budget.rec_count),
      .sum_loops_done(),
      .tl_fail       (),
      .rf_fail       (),
      .adm_fail      (),
      .rec_fail      (),
      .abort_lead    ()
  );

`define TB_BUDGET_SAME(name) \
  if (dut.u_config.u_check.u_budget.name !== u_budget_twin.name) begin \
    budget_differs++; \
    if (budget_first == "") budget_first = $sformatf("%s at %0t", `"name`", $time); \
  end

  bit    budget_armed = 1'b0;
  int    budget_differs = 0;  // register cycles that differ after the first reset
  int    budget_initial = 0;  // registers that differ at the start
  int    budget_checks = 0;  // commit checks seen
  string budget_first = "";

  always @(posedge clk) begin
    if (rst) budget_armed <= 1'b1;
    if (!budget_armed) begin
      budget_initial = 0;
      `TB_BUDGET_SAME(sum_a_reg)
      `TB_BUDGET_SAME(sum_b_reg)
      `TB_BUDGET_SAME(sum_c_reg)
      `TB_BUDGET_SAME(z_reg)
      `TB_BUDGET_SAME(rf_len_reg)
      budget_initial = budget_differs;
      budget_differs = 0;
      budget_first = "";
    end else begin
      if (dut.u_config.u_check.u_budget.start) budget_checks++;
      `TB_BUDGET_SAME(al_reg)
      `TB_BUDGET_SAME(span_reg)
      `TB_BUDGET_SAME(span_neg_reg)
      `TB_BUDGET_SAME(d3_reg)
      `TB_BUDGET_SAME(z_reg)
      `TB_BUDGET_SAME(tl_fail_reg)
      `TB_BUDGET_SAME(rf_ew_reg)
      `TB_BUDGET_SAME(rf_burst_reg)
      `TB_BUDGET_SAME(rf_len_reg)
      `TB_BUDGET_SAME(rf_ewb_reg)
      `TB_BUDGET_SAME(rf_qwe_reg)
      `TB_BUDGET_SAME(rf_fail_reg)
      `TB_BUDGET_SAME(acc_split_reg)
      `TB_BUDGET_SAME(acc_poll_reg)
      `TB_BUDGET_SAME(split_left_reg)
      `TB_BUDGET_SAME(poll_left_reg)
      `TB_BUDGET_SAME(ovh_poll_reg)
      `TB_BUDGET_SAME(sum_a_reg)
      `TB_BUDGET_SAME(sum_b_reg)
      `TB_BUDGET_SAME(sum_c_reg)
      `TB_BUDGET_SAME(rec_sum_reg)
      `TB_BUDGET_SAME(adm_fail_reg)
      `TB_BUDGET_SAME(rec_fail_reg)
    end
  end

`undef TB_BUDGET_SAME

  task automatic check_budget_known();
    phase = "commit check registers from random initial values";
    $display("commit check registers: %0d of 5 wide ones differ at the start, %0d checks seen",
             budget_initial, budget_checks);
    check(budget_initial > 0, "the two budget blocks start from different random values");
    check(budget_checks > 0, "commit checks seen by the budget twin");
    check_eq(budget_differs, 0, $sformatf(
             "budget register cycles that depend on initial values (first %s)", budget_first));
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_csr seed %0d", seed);

    // Both resets, then the sweep
    repeat (10) @(posedge aclk);
    @(negedge clk);
    rst = 1'b0;
    @(negedge aclk);
    aresetn = 1'b1;
    phase   = "sweep";
    begin
      int t;
      t = 0;
      while (!sys_ready) begin
        @(negedge aclk);
        check(!awready && !arready && !wready, "no AXI ready before the sweep ends");
        t++;
      end
      check(t > 200, "sweep lasts about 1,024 cycles");
    end
    wait_ready();

    test_reset_values();
    test_unmapped_and_strobe();
    test_flags_counters();
    test_clear_meets_event();
    test_snapshot();
    test_window();
    test_commit_pass();
    test_table_ports();
    test_shadow_pending();
    test_refusals();
    test_periphery();
    if (STAT_EN) test_stat_window();
    else test_stat_absent();
    test_reset_mid_commit();
    test_clk_reset();
    test_axi_reset();
    test_check_map();
    test_check_reset_sweep();
    test_check_pin_order();
    test_response_stall();
    test_write_in_run();
    test_bank_hold();
    check_budget_known();

    if (errors == 0 && checks > 500) $display("PASS tb_csr (%0d checks)", checks);
    else $display("FAIL tb_csr: %0d errors in %0d checks", errors, checks);
    $finish;
  end

endmodule
