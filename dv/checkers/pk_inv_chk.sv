`timescale 1ps / 1ps

module pk_inv_chk (
    input logic        clk,
    input logic        rst,
    input logic        s_axil_aclk,
    input logic        s_axil_aresetn,
    input logic        s_axil_awvalid,
    input logic        s_axil_awready,
    input logic        s_axil_wvalid,
    input logic        s_axil_wready,
    input logic [ 1:0] s_axil_bresp,
    input logic        s_axil_bvalid,
    input logic        s_axil_bready,
    input logic        s_axil_arvalid,
    input logic        s_axil_arready,
    input logic [31:0] s_axil_rdata,
    input logic [ 1:0] s_axil_rresp,
    input logic        s_axil_rvalid,
    input logic        s_axil_rready,
    input logic        s_rpt_tvalid,
    input logic        s_rpt_tready,
    input logic        s_ntc_tready,
    input logic        m_map_tvalid,
    input logic        m_map_tready,
    input logic [63:0] m_map_tdata,
    input logic        m_map_tlast,
    input logic        brx_reset,
    input logic        brx_reset_lane,
    input logic [ 1:0] brx_profile,
    input logic        brx_lock_open,
    input logic        brx_lock_open_lane,
    input logic        brx_lock_close,
    input logic        brx_lock_close_lane
);

  // MAP STREAM HOLD
  a_map_hold :
  assert property (@(posedge clk) disable iff (rst)
    m_map_tvalid && !m_map_tready |=> m_map_tvalid && $stable(m_map_tdata) && $stable(m_map_tlast))
  else tb_top.fail("map beat changed or dropped while TREADY was low");

  // QUIET IN RESET
  // A synchronous reset takes hold only at the first edge, so the check starts
  // one edge into each domain's reset.
  logic clk_edge_seen = 1'b0;
  logic axi_edge_seen = 1'b0;

  always @(posedge clk) clk_edge_seen <= 1'b1;
  always @(posedge s_axil_aclk) axi_edge_seen <= 1'b1;

  a_rst_quiet :
  assert property (@(posedge clk)
    clk_edge_seen && rst && $past(rst) |-> !s_rpt_tready && !s_ntc_tready && !m_map_tvalid
                          && !brx_reset && !brx_lock_open && !brx_lock_close)
  else tb_top.fail("a port of the clk domain is active while rst is high");

  a_axi_rst_quiet :
  assert property (@(posedge s_axil_aclk)
    axi_edge_seen && !s_axil_aresetn && $past(!s_axil_aresetn) |-> !s_axil_awready && !s_axil_wready
                                                  && !s_axil_arready && !s_axil_bvalid && !s_axil_rvalid)
  else tb_top.fail("AXI slave active while s_axil_aresetn is low");

  // AXI RESPONSE HOLD
  a_b_hold :
  assert property (@(posedge s_axil_aclk) disable iff (!s_axil_aresetn)
    s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp))
  else tb_top.fail("write response dropped or changed before BREADY");

  a_r_hold :
  assert property (@(posedge s_axil_aclk) disable iff (!s_axil_aresetn)
    s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(s_axil_rdata) && $stable(s_axil_rresp))
  else tb_top.fail("read data dropped or changed before RREADY");

  // STROBES ON THEIR WORDS
  a_profile_idle :
  assert property (@(posedge clk) disable iff (rst) !brx_reset |-> brx_profile == 2'd0)
  else tb_top.fail($sformatf("brx_profile %0d without brx_reset", brx_profile));

  a_reset_word :
  assert property (@(posedge clk) disable iff (rst || !tb_top.brx.enabled)
    brx_reset == tb_top.brx.exp_fire[0]
    && (!brx_reset || (brx_reset_lane == tb_top.brx.exp_fire_lane[0]
                       && brx_profile == tb_top.brx.exp_fire_prof)))
  else tb_top.fail("receiver reset strobe off its word");

  a_open_word :
  assert property (@(posedge clk) disable iff (rst || !tb_top.brx.enabled)
    brx_lock_open == tb_top.brx.exp_fire[1]
    && (!brx_lock_open || brx_lock_open_lane == tb_top.brx.exp_fire_lane[1]))
  else tb_top.fail("lock open strobe off its word");

  a_close_word :
  assert property (@(posedge clk) disable iff (rst || !tb_top.brx.enabled)
    brx_lock_close == tb_top.brx.exp_fire[2]
    && (!brx_lock_close || brx_lock_close_lane == tb_top.brx.exp_fire_lane[2]))
  else tb_top.fail("lock close strobe off its word");

  // EQUALIZED ARRIVALS
  // In equalized time a burst's transmission, which starts after its guard, must not begin
  // before the previous burst has ended plus that guard. The arrivals themselves, which
  // drift within the guard, must never overlap.
  longint last_arrival_end = -(1 << 40);
  longint last_planned_end = -(1 << 40);
  longint arrivals_checked = 0;

  always @(posedge clk) begin
    if (rst) begin
      last_arrival_end <= -(1 << 40);
      last_planned_end <= -(1 << 40);
    end else if (tb_top.pop.arr_valid) begin
      last_arrival_end <= tb_top.pop.arr_end_bits;
      last_planned_end <= tb_top.pop.arr_end_bits - tb_top.pop.arr_offset_bits;
      arrivals_checked++;
    end
  end

  a_arrival_guard :
  assert property (@(posedge clk) disable iff (rst)
    tb_top.pop.arr_valid |-> tb_top.pop.arr_start_bits - tb_top.pop.arr_offset_bits
                             >= last_planned_end + tb_top.pop.arr_guard_bits)
  else tb_top.fail($sformatf("burst of ONU %0d planned to arrive at bit %0d, previous ends at bit %0d, guard %0d bits",
                             tb_top.pop.arr_onu, tb_top.pop.arr_start_bits - tb_top.pop.arr_offset_bits,
                             last_planned_end, tb_top.pop.arr_guard_bits));

  a_arrival_overlap :
  assert property (@(posedge clk) disable iff (rst)
    tb_top.pop.arr_valid |-> tb_top.pop.arr_start_bits >= last_arrival_end)
  else tb_top.fail($sformatf("burst of ONU %0d arrives at bit %0d, previous ends at bit %0d",
                             tb_top.pop.arr_onu, tb_top.pop.arr_start_bits, last_arrival_end));

  // FRAME CAPACITY AND ASSURED GRANTS
  // The map stream is parsed here again so that both checks use the port alone.
  bit in_map = 1'b0;
  int map_frame = 0;
  int burst_words = 0;
  int burst_end_max = 0;
  int granted[1024];
  logic map_end = 1'b0;
  int map_end_words = 0;
  int map_end_last = 0;
  int assured_short = 0;
  int assured_first = 0;
  int assured_got = 0;
  int assured_need = 0;
  longint assured_checked = 0;  // allocation grants compared with their assured floor

  always @(posedge clk) begin
    map_end <= 1'b0;
    if (rst) in_map = 1'b0;
    else if (m_map_tvalid && m_map_tready) begin
      case (m_map_tdata[63:60])
        4'h1: begin
          in_map = 1'b1;
          map_frame = m_map_tdata[31:0];
          burst_words = 0;
          burst_end_max = 0;
          for (int a = 0; a < 1024; a++) granted[a] = 0;
        end
        4'h3: begin
          burst_words += int'(m_map_tdata[16:0]);
          if (int'(m_map_tdata[33:17]) + int'(m_map_tdata[16:0]) > burst_end_max)
            burst_end_max = int'(m_map_tdata[33:17]) + int'(m_map_tdata[16:0]);
        end
        4'h2: granted[m_map_tdata[49:40]] += int'(m_map_tdata[16:0]);
        4'hF:
        if (in_map) begin
          in_map = 1'b0;
          map_end <= 1'b1;
          map_end_words <= burst_words;
          map_end_last <= burst_end_max;
          assured_short = 0;
          // Variables of a procedural block are static, so they are assigned, not initialized.
          if (!m_map_tdata[59]) begin
            int e;
            e = tb_top.epoch_of_map(map_frame);
            for (int a = 0; a < 1024; a++) begin
              int need;
              need = int'(tb_top.ep_fixed[e][a] >> 6) + int'(tb_top.ep_assured[e][a] >> 6);
              if (tb_top.ep_en[e][a] && tb_top.pop.backlog_run[a] >= 0
                  && tb_top.pop.backlog_run[a] <= map_frame - 2) assured_checked++;
              if (tb_top.ep_en[e][a] && tb_top.pop.backlog_run[a] >= 0
                  && tb_top.pop.backlog_run[a] <= map_frame - 2 && granted[a] < need) begin
                if (assured_short == 0) begin
                  assured_first = a;
                  assured_got = granted[a];
                  assured_need = need;
                end
                assured_short++;
              end
            end
          end
        end
        default: ;
      endcase
    end
  end

  a_frame_capacity :
  assert property (@(posedge clk) disable iff (rst)
    map_end |-> map_end_words <= 100000 - tb_top.quiet_of(map_frame) && map_end_last <= 100000)
  else tb_top.fail($sformatf("map %0d bursts take %0d words and end at word %0d", map_frame,
                             map_end_words, map_end_last));

  a_assured :
  assert property (@(posedge clk) disable iff (rst) map_end |-> assured_short == 0)
  else tb_top.fail($sformatf("map %0d: %0d backlogged allocations under their assured grant, first %0d got %0d of %0d words",
                             map_frame, assured_short, assured_first, assured_got, assured_need));

endmodule

bind pk_top pk_inv_chk inv_chk (.*);
