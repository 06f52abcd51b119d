`timescale 1ps / 1ps

module tb_xcheck;

  localparam CLK_HALF_HI = 938;
  localparam CLK_HALF_LO = 937;
  localparam ACLK_HALF = 2500;
  localparam FRAME_WORDS = 100000;
  localparam RESET_CYCLES = 32;
  localparam STROBE_LEAD = 300;  // clk cycles from the end of reset to the first strobe
  localparam AXI_TIMEOUT = 4000;

  // Inputs change this long after the edge that launched them.
  localparam DRIVE = 100;

  // REGISTERS
  localparam [11:0] REG_ID = 12'h000;
  localparam [11:0] REG_VERSION = 12'h004;
  localparam [11:0] REG_CAPABILITY = 12'h008;
  localparam [11:0] REG_CTRL = 12'h010;
  localparam [11:0] REG_STATUS = 12'h014;
  localparam [11:0] REG_FLAGS = 12'h020;
  localparam [11:0] REG_IRQ_EN = 12'h024;
  localparam [11:0] REG_TIME_FRAME = 12'h030;
  localparam [11:0] REG_TIME_WORD = 12'h034;
  localparam [11:0] REG_CNT_BASE = 12'h040;
  localparam [11:0] REG_CUTOFF = 12'h080;
  localparam [11:0] REG_DEADLINE = 12'h084;
  localparam [11:0] REG_PROF_BASE = 12'h100;
  localparam [11:0] REG_PIN_BASE = 12'h200;
  localparam [11:0] REG_TBL_CMD = 12'h300;
  localparam [11:0] REG_TBL_DATA0 = 12'h310;
  localparam [11:0] REG_STAT_INDEX = 12'h320;

  // CLOCKS
  reg clk = 1'b0;
  reg aclk = 1'b0;

  always begin
    #(CLK_HALF_LO) clk = 1'b1;
    #(CLK_HALF_HI) clk = 1'b0;
  end

  always #(ACLK_HALF) aclk = ~aclk;

  // DUT PORTS
  reg rst = 1'b1;
  reg aresetn = 1'b0;
  reg [11:0] s_axil_awaddr = 12'h0;
  reg s_axil_awvalid = 1'b0;
  wire s_axil_awready;
  reg [31:0] s_axil_wdata = 32'h0;
  reg [3:0] s_axil_wstrb = 4'h0;
  reg s_axil_wvalid = 1'b0;
  wire s_axil_wready;
  wire [1:0] s_axil_bresp;
  wire s_axil_bvalid;
  reg s_axil_bready = 1'b0;
  reg [11:0] s_axil_araddr = 12'h0;
  reg s_axil_arvalid = 1'b0;
  wire s_axil_arready;
  wire [31:0] s_axil_rdata;
  wire [1:0] s_axil_rresp;
  wire s_axil_rvalid;
  reg s_axil_rready = 1'b0;
  wire irq;
  reg s_rpt_tvalid = 1'b0;
  wire s_rpt_tready;
  reg [63:0] s_rpt_tdata = 64'h0;
  reg s_ntc_tvalid = 1'b0;
  wire s_ntc_tready;
  reg [63:0] s_ntc_tdata = 64'h0;
  wire m_map_tvalid;
  reg m_map_tready = 1'b0;
  wire [63:0] m_map_tdata;
  wire m_map_tlast;
  reg frame_strobe = 1'b0;
  reg frame_strobe_lane = 1'b0;
  reg phy_meas_valid = 1'b0;
  reg [16:0] phy_meas_word = 17'h0;
  reg [4:0] phy_meas_bit = 5'h0;
  reg phy_meas_lane = 1'b0;
  reg [1:0] phy_energy = 2'b00;
  wire brx_reset;
  wire brx_reset_lane;
  wire [1:0] brx_profile;
  wire brx_lock_open;
  wire brx_lock_open_lane;
  wire brx_lock_close;
  wire brx_lock_close_lane;

  pk_top dut (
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

  // RUN LENGTH AND COUNTS
  integer cycles_limit;
  integer seed;
  integer clk_cycle = 0;
  integer aclk_cycle = 0;
  integer clk_checked = 0;
  integer aclk_checked = 0;
  integer rst_end_cycle = -1;
  integer aresetn_end_cycle = -1;
  integer axi_writes = 0;
  integer axi_reads = 0;
  integer reports_sent = 0;
  integer notices_sent = 0;
  integer strobes_sent = 0;
  integer map_beats = 0;
  integer brx_strobes = 0;
  integer irq_cycles = 0;
  reg clk_check_on = 1'b0;
  reg aclk_check_on = 1'b0;
  reg failed = 1'b0;

  initial begin
    if (!$value$plusargs("CYCLES=%d", cycles_limit)) cycles_limit = 4000;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    $display("xcheck: %0d clk cycles after reset, seed %0d", cycles_limit, seed);
  end

  always @(posedge clk) clk_cycle <= clk_cycle + 1;
  always @(posedge aclk) aclk_cycle <= aclk_cycle + 1;

  // RESET
  initial begin
    repeat (RESET_CYCLES) @(posedge clk);
    @(posedge aclk);
    aresetn <= #(DRIVE) 1'b1;
    aresetn_end_cycle = aclk_cycle;
    @(posedge clk);
    rst <= #(DRIVE) 1'b0;
    rst_end_cycle = clk_cycle;
  end

  // Outputs are sampled at the falling edge. Inputs change only just after a
  // rising edge, so the sampled values are the ones the next rising edge sees.
  always @(negedge clk) if (!rst) clk_check_on <= 1'b1;
  always @(negedge aclk) if (aresetn) aclk_check_on <= 1'b1;

  // KNOWN-VALUE CHECK
  task fail_x;
    input [8*24-1:0] name;
    input integer at_cycle;
    input [8*5-1:0] clock_name;
    begin
      if (!failed) begin
        failed = 1'b1;
        $display("FAIL xcheck: %0s is unknown at %0s cycle %0d (%0d cycles after reset)", name,
                 clock_name, at_cycle, at_cycle - (clock_name == "clk" ? rst_end_cycle : aresetn_end_cycle));
        $finish;
      end
    end
  endtask

  always @(negedge clk) begin
    if (clk_check_on && !failed) begin
      if (^s_rpt_tready === 1'bx) fail_x("s_rpt_tready", clk_cycle, "clk");
      if (^s_ntc_tready === 1'bx) fail_x("s_ntc_tready", clk_cycle, "clk");
      if (^m_map_tvalid === 1'bx) fail_x("m_map_tvalid", clk_cycle, "clk");
      if (^brx_reset === 1'bx) fail_x("brx_reset", clk_cycle, "clk");
      if (^brx_lock_open === 1'bx) fail_x("brx_lock_open", clk_cycle, "clk");
      if (^brx_lock_close === 1'bx) fail_x("brx_lock_close", clk_cycle, "clk");
      if (m_map_tvalid === 1'b1 && ^m_map_tlast === 1'bx) fail_x("m_map_tlast", clk_cycle, "clk");
      if (m_map_tvalid === 1'b1 && ^m_map_tdata === 1'bx) fail_x("m_map_tdata", clk_cycle, "clk");
      if (brx_reset === 1'b1 && ^{brx_reset_lane, brx_profile} === 1'bx)
        fail_x("brx_reset_lane/profile", clk_cycle, "clk");
      if (brx_lock_open === 1'b1 && ^brx_lock_open_lane === 1'bx) fail_x("brx_lock_open_lane", clk_cycle, "clk");
      if (brx_lock_close === 1'b1 && ^brx_lock_close_lane === 1'bx)
        fail_x("brx_lock_close_lane", clk_cycle, "clk");
      clk_checked = clk_checked + 1;
      if (clk_checked % 500 == 0) $display("xcheck: %0d clk cycles checked at %0t", clk_checked, $realtime);
      if (m_map_tvalid && m_map_tready) map_beats = map_beats + 1;
      if (brx_reset || brx_lock_open || brx_lock_close) brx_strobes = brx_strobes + 1;
    end
  end

  always @(negedge aclk) begin
    if (aclk_check_on && !failed) begin
      if (^s_axil_awready === 1'bx) fail_x("s_axil_awready", aclk_cycle, "aclk");
      if (^s_axil_wready === 1'bx) fail_x("s_axil_wready", aclk_cycle, "aclk");
      if (^s_axil_bvalid === 1'bx) fail_x("s_axil_bvalid", aclk_cycle, "aclk");
      if (^s_axil_arready === 1'bx) fail_x("s_axil_arready", aclk_cycle, "aclk");
      if (^s_axil_rvalid === 1'bx) fail_x("s_axil_rvalid", aclk_cycle, "aclk");
      if (^irq === 1'bx) fail_x("irq", aclk_cycle, "aclk");
      if (s_axil_bvalid === 1'b1 && ^s_axil_bresp === 1'bx) fail_x("s_axil_bresp", aclk_cycle, "aclk");
      if (s_axil_rvalid === 1'b1 && ^s_axil_rresp === 1'bx) fail_x("s_axil_rresp", aclk_cycle, "aclk");
      if (s_axil_rvalid === 1'b1 && ^s_axil_rdata === 1'bx) fail_x("s_axil_rdata", aclk_cycle, "aclk");
      aclk_checked = aclk_checked + 1;
      if (irq) irq_cycles = irq_cycles + 1;
    end
  end

  // END OF RUN
  always @(negedge clk) begin
    if (clk_checked >= cycles_limit && !failed) begin
      $display("traffic: %0d AXI writes, %0d AXI reads, %0d reports, %0d notices, %0d frame strobes", axi_writes,
               axi_reads, reports_sent, notices_sent, strobes_sent);
      $display("outputs: %0d map beats, %0d cycles with a receiver strobe, %0d aclk cycles with irq", map_beats,
               brx_strobes, irq_cycles);
      $display("PASS xcheck: %0d clk cycles and %0d s_axil_aclk cycles checked after reset", clk_checked,
               aclk_checked);
      $finish;
    end
  end

  // RANDOM NUMBERS
  // One generator per stream, so that the streams do not shift one another.
  integer rpt_rng;
  integer ntc_rng;
  integer phy_rng;
  integer map_rng;
  integer axi_rng;

  initial begin
    rpt_rng = seed * 3 + 1;
    ntc_rng = seed * 5 + 2;
    phy_rng = seed * 7 + 3;
    map_rng = seed * 11 + 4;
    axi_rng = seed * 13 + 5;
  end

  // FRAME STROBES
  // Frame f starts 2/3 of its first word count after the first strobe, on lane 1
  // when that count leaves a remainder of 1.
  reg [63:0] strobe_origin = 64'h0;
  reg [63:0] strobe_next = 64'h0;
  reg [63:0] strobe_words = 64'h0;
  reg strobe_armed = 1'b0;

  always @(posedge clk) begin
    if (rst_end_cycle >= 0 && !strobe_armed) begin
      strobe_armed <= 1'b1;
      strobe_origin <= clk_cycle + STROBE_LEAD;
      strobe_next <= clk_cycle + STROBE_LEAD;
      strobe_words <= 64'h0;
    end
    if (strobe_armed && clk_cycle + 1 == strobe_next) begin
      frame_strobe <= #(DRIVE) 1'b1;
      frame_strobe_lane <= #(DRIVE) (strobe_words % 3) == 1;
      strobes_sent <= strobes_sent + 1;
      strobe_words <= strobe_words + FRAME_WORDS;
      strobe_next <= strobe_origin + (2 * (strobe_words + FRAME_WORDS)) / 3;
    end else begin
      frame_strobe <= #(DRIVE) 1'b0;
      frame_strobe_lane <= #(DRIVE) 1'b0;
    end
  end

  // REPORT STREAM
  // Half the beats are well formed (reserved bits zero, allocation in range), the
  // rest are random and hit the drop causes.
  reg rpt_ready_seen = 1'b0;
  reg ntc_ready_seen = 1'b0;
  reg map_valid_seen = 1'b0;

  always @(negedge clk) begin
    rpt_ready_seen <= s_rpt_tready;
    ntc_ready_seen <= s_ntc_tready;
  end

  function [63:0] report_beat;
    input [31:0] r0;
    input [31:0] r1;
    begin
      if (r0[31]) report_beat = {r1, r0};
      else report_beat = {8'h0, r1[23:0], 5'h0, r0[26:24], r0[23:16], 4'h0, 2'b00, r0[9:0]};
    end
  endfunction

  function [63:0] notice_beat;
    input [31:0] r0;
    input [31:0] r1;
    begin
      if (r0[31]) notice_beat = {r1, r0};
      else notice_beat = {15'h0, r1[16:0], 8'h0, r0[23:16], 4'h0, 2'b00, r0[9:0]};
    end
  endfunction

  // A stream draws when it is idle or its beat was taken, and one draw in period
  // is a beat. The two words are drawn in the order the beat functions take them.
  task stream_step;
    input valid;
    input ready_seen;
    input [63:0] data;
    input integer period;
    input notice;
    inout integer rng;
    inout integer sent;
    output next_valid;
    output [63:0] next_data;
    reg [31:0] low;
    reg [31:0] high;
    begin
      next_valid = valid;
      next_data = data;
      if (!valid || ready_seen) begin
        if (valid) sent = sent + 1;
        next_valid = $random(rng) % period == 0;
        if (next_valid) begin
          low = $random(rng);
          high = $random(rng);
          next_data = notice ? notice_beat(low, high) : report_beat(low, high);
        end
      end
    end
  endtask

  reg rpt_valid;
  reg [63:0] rpt_data;
  reg ntc_valid;
  reg [63:0] ntc_data;

  always @(posedge clk) begin
    if (!rst && rst_end_cycle >= 0) begin
      stream_step(s_rpt_tvalid, rpt_ready_seen, s_rpt_tdata, 4, 1'b0, rpt_rng, reports_sent, rpt_valid, rpt_data);
      s_rpt_tvalid <= #(DRIVE) rpt_valid;
      s_rpt_tdata <= #(DRIVE) rpt_data;

      stream_step(s_ntc_tvalid, ntc_ready_seen, s_ntc_tdata, 8, 1'b1, ntc_rng, notices_sent, ntc_valid, ntc_data);
      s_ntc_tvalid <= #(DRIVE) ntc_valid;
      s_ntc_tdata <= #(DRIVE) ntc_data;
    end
  end

  // FRAMER AND PHY
  reg [31:0] map_draw;
  reg [31:0] phy_draw;

  always @(posedge clk) begin
    if (!rst && rst_end_cycle >= 0) begin
      map_draw = $random(map_rng);
      if (map_draw[3:0] == 4'h0) m_map_tready <= #(DRIVE) ~m_map_tready;
      phy_draw = $random(phy_rng);
      phy_meas_valid <= #(DRIVE) phy_draw[4:0] == 5'h0;
      phy_meas_word <= #(DRIVE) $random(phy_rng);
      phy_meas_bit <= #(DRIVE) phy_draw[9:5];
      phy_meas_lane <= #(DRIVE) phy_draw[10];
      phy_energy <= #(DRIVE) phy_draw[12:11] & {2{phy_draw[13]}};
    end
  end

  // AXI MASTER
  reg awready_seen;
  reg wready_seen;
  reg bvalid_seen;
  reg arready_seen;
  reg rvalid_seen;
  reg [1:0] bresp_seen;
  reg [1:0] rresp_seen;
  reg [31:0] rdata_seen;

  always @(negedge aclk) begin
    awready_seen <= s_axil_awready;
    wready_seen <= s_axil_wready;
    bvalid_seen <= s_axil_bvalid;
    arready_seen <= s_axil_arready;
    rvalid_seen <= s_axil_rvalid;
    bresp_seen <= s_axil_bresp;
    rresp_seen <= s_axil_rresp;
    rdata_seen <= s_axil_rdata;
  end

  task axi_timeout;
    input [8*8-1:0] what;
    input [11:0] addr;
    begin
      if (!failed) begin
        failed = 1'b1;
        $display("FAIL xcheck: AXI %0s of 0x%03h got no response within %0d aclk cycles", what, addr, AXI_TIMEOUT);
        $finish;
      end
    end
  endtask

  task axi_write;
    input [11:0] addr;
    input [31:0] data;
    integer waited;
    reg aw_done;
    reg w_done;
    begin
      @(posedge aclk);
      s_axil_awaddr <= #(DRIVE) addr;
      s_axil_awvalid <= #(DRIVE) 1'b1;
      s_axil_wdata <= #(DRIVE) data;
      s_axil_wstrb <= #(DRIVE) 4'hF;
      s_axil_wvalid <= #(DRIVE) 1'b1;
      s_axil_bready <= #(DRIVE) 1'b1;
      aw_done = 1'b0;
      w_done = 1'b0;
      waited = 0;
      @(posedge aclk);
      while (!(aw_done && w_done && bvalid_seen) && waited < AXI_TIMEOUT) begin
        if (s_axil_awvalid && awready_seen && !aw_done) begin
          aw_done = 1'b1;
          s_axil_awvalid <= #(DRIVE) 1'b0;
        end
        if (s_axil_wvalid && wready_seen && !w_done) begin
          w_done = 1'b1;
          s_axil_wvalid <= #(DRIVE) 1'b0;
        end
        if (!(aw_done && w_done && bvalid_seen)) begin
          @(posedge aclk);
          waited = waited + 1;
        end
      end
      if (waited >= AXI_TIMEOUT) axi_timeout("write", addr);
      s_axil_bready <= #(DRIVE) 1'b0;
      axi_writes = axi_writes + 1;
    end
  endtask

  task axi_read;
    input [11:0] addr;
    output [31:0] data;
    integer waited;
    reg ar_done;
    begin
      @(posedge aclk);
      s_axil_araddr <= #(DRIVE) addr;
      s_axil_arvalid <= #(DRIVE) 1'b1;
      s_axil_rready <= #(DRIVE) 1'b1;
      ar_done = 1'b0;
      waited = 0;
      @(posedge aclk);
      while (!(ar_done && rvalid_seen) && waited < AXI_TIMEOUT) begin
        if (s_axil_arvalid && arready_seen && !ar_done) begin
          ar_done = 1'b1;
          s_axil_arvalid <= #(DRIVE) 1'b0;
        end
        if (!(ar_done && rvalid_seen)) begin
          @(posedge aclk);
          waited = waited + 1;
        end
      end
      if (waited >= AXI_TIMEOUT) axi_timeout("read", addr);
      data = rdata_seen;
      s_axil_rready <= #(DRIVE) 1'b0;
      axi_reads = axi_reads + 1;
    end
  endtask

  // REGISTER TRAFFIC
  // Waits for READY, then writes a small configuration into the shadow bank, starts a
  // commit check, and goes on with reads and writes at random addresses.
  reg [31:0] value;
  reg [31:0] draw;
  integer polls;
  integer index;

  initial begin
    @(posedge aclk);
    while (!aresetn) @(posedge aclk);
    repeat (4) @(posedge aclk);
    polls = 0;
    value = 32'h0;
    while (value[1] !== 1'b1 && polls < 400) begin
      axi_read(REG_STATUS, value);
      polls = polls + 1;
    end
    if (value[1] !== 1'b1 && !failed) begin
      failed = 1'b1;
      $display("FAIL xcheck: STATUS.READY not set after %0d reads", polls);
      $finish;
    end

    axi_read(REG_ID, value);
    axi_read(REG_VERSION, value);
    axi_read(REG_CAPABILITY, value);
    axi_write(REG_IRQ_EN, 32'hFFFF_FFFF);
    axi_write(REG_CUTOFF, 32'd20000);
    axi_write(REG_DEADLINE, 32'd40000);
    axi_write(REG_PROF_BASE, 32'h2810_4020);
    axi_write(REG_PROF_BASE + 4, 32'h0000_2850);
    axi_write(REG_PIN_BASE, 32'h8000_1000);
    axi_write(REG_PIN_BASE + 4, 32'h0000_0100);

    // two SLA entries and their ONU, read back
    for (index = 0; index < 2; index = index + 1) begin
      axi_write(REG_TBL_DATA0, 32'd640);
      axi_write(REG_TBL_DATA0 + 4, 32'd6400);
      axi_write(REG_TBL_DATA0 + 8, 32'h0A00_2000);
      axi_write(REG_TBL_DATA0 + 12, 32'h8000_0000);
      axi_write(REG_TBL_CMD, 32'h8000_0000 | index);
    end
    axi_write(REG_TBL_DATA0, 32'd3000);
    axi_write(REG_TBL_DATA0 + 4, 32'h0200_0002);
    axi_write(REG_TBL_CMD, 32'h8001_0000);
    axi_write(REG_TBL_CMD, 32'h0000_0001);
    for (index = 0; index < 4; index = index + 1) axi_read(REG_TBL_DATA0 + 4 * index, value);
    axi_write(REG_TBL_CMD, 32'h0001_0000);
    axi_read(REG_TBL_DATA0, value);
    axi_write(REG_CTRL, 32'h1);
    axi_read(REG_CTRL, value);
    axi_read(REG_STAT_INDEX, value);

    // random accesses, writes kept to a few registers without side effects on the run
    forever begin
      draw = $random(axi_rng);
      case (draw[2:0])
        3'd0: axi_write(REG_FLAGS, $random(axi_rng));
        3'd1: axi_write(REG_CNT_BASE + {draw[7:4], 2'b00}, 32'h0);
        3'd2: axi_read(REG_TIME_FRAME, value);
        3'd3: axi_read(REG_TIME_WORD, value);
        3'd4: axi_write(REG_TBL_CMD, {draw[31], 12'h0, 1'b0, draw[17:16], 6'h0, draw[27:18]});
        default: axi_read({draw[19:10], 2'b00}, value);
      endcase
    end
  end

endmodule
