// Port skeleton, body to be written.
`include "pk_defs.vh"

module pk_csr #(
    parameter NOTICE_EN = 1,
    parameter STAT_EN   = 1,
    parameter ROGUE_EN  = 1
) (
    input  wire  s_axil_aclk,
    input  wire  s_axil_aresetn,
    input  wire [`PK_AXIL_AW-1:0] s_axil_awaddr,
    input  wire  s_axil_awvalid,
    output wire  s_axil_awready,
    input  wire [`PK_AXIL_DW-1:0] s_axil_wdata,
    input  wire [3:0] s_axil_wstrb,
    input  wire  s_axil_wvalid,
    output wire  s_axil_wready,
    output wire [1:0] s_axil_bresp,
    output wire  s_axil_bvalid,
    input  wire  s_axil_bready,
    input  wire [`PK_AXIL_AW-1:0] s_axil_araddr,
    input  wire  s_axil_arvalid,
    output wire  s_axil_arready,
    output wire [`PK_AXIL_DW-1:0] s_axil_rdata,
    output wire [1:0] s_axil_rresp,
    output wire  s_axil_rvalid,
    input  wire  s_axil_rready,
    output wire  irq,
    input  wire  clk,
    input  wire  rst,
    input  wire [4:0] unit_init_done,
    output wire  sys_ready,
    input  wire [`PK_FRAME_W-1:0] tb_frame,
    input  wire [`PK_FCYC_W-1:0] tb_fcyc,
    input  wire  tb_sf_start,
    input  wire  tb_locked,
    input  wire [`PK_WORD_W-1:0] tb_snap_word,
    input  wire [`PK_FCYC_W-1:0] tb_snap_fcyc,
    output wire  snap_req,
    input  wire  dba_busy,
    output wire [`PK_FCYC_W-1:0] cfg_cutoff,
    output wire [`PK_FCYC_W-1:0] cfg_deadline,
    output wire [7:0] cfg_poll_period,
    output wire [15:0] cfg_poll_words,
    output wire [7:0] cfg_poll_limit,
    output wire [7:0] cfg_stale_frames,
    output wire [`PK_WORD_W-1:0] cfg_qw_allow,
    output wire [17:0] cfg_abort_lead,
    output wire [`PK_EQD_W-1:0] cfg_eqd_max,
    output wire [15:0] cfg_resp_time,
    output wire [255:0] cfg_profiles,
    output wire [9:0] cfg_ovh_max,
    output wire [2047:0] cfg_pinned,
    output wire [159:0] cfg_pin_order,
    output wire [5:0] cfg_pin_count,
    output wire  cfg_swap,
    output wire [`PK_NUM_ONU-1:0] cfg_onu_changed,
    input  wire  dba_sla_rd_en,
    input  wire [`PK_ALLOC_W-1:0] dba_sla_rd_addr,
    input  wire  rpt_sla_rd_en,
    input  wire [`PK_ALLOC_W-1:0] rpt_sla_rd_addr,
    output wire  rpt_sla_rd_gnt,
    output wire  sla_rd_valid_dba,
    output wire  sla_rd_valid_rpt,
    output wire [127:0] sla_rd_data,
    input  wire  dba_onu_rd_en,
    input  wire [`PK_ONU_W-1:0] dba_onu_rd_addr,
    input  wire  range_onu_rd_en,
    input  wire [`PK_ONU_W-1:0] range_onu_rd_addr,
    output wire  range_onu_rd_gnt,
    output wire  onu_rd_valid_dba,
    output wire  onu_rd_valid_range,
    output wire [63:0] onu_rd_data,
    output wire  dbg_req,
    output wire  dbg_sel,
    output wire [`PK_ALLOC_W-1:0] dbg_addr,
    input  wire  dbg_ack,
    input  wire [127:0] dbg_rdata,
    input  wire  ev_deadline,
    input  wire  ev_pin_drop,
    input  wire  tb_missing,
    input  wire  tb_slip,
    input  wire  ev_rpt_accepted,
    input  wire [`PK_DROP_N-1:0] ev_rpt_drop,
    input  wire  ev_stale,
    input  wire  ev_map_sent,
    input  wire  ev_map_abort,
    input  wire  ev_cut,
    input  wire  ev_brx_late
);

  assign s_axil_awready = 0;
  assign s_axil_wready = 0;
  assign s_axil_bresp = 0;
  assign s_axil_bvalid = 0;
  assign s_axil_arready = 0;
  assign s_axil_rdata = 0;
  assign s_axil_rresp = 0;
  assign s_axil_rvalid = 0;
  assign irq = 0;
  assign sys_ready = 0;
  assign snap_req = 0;
  assign cfg_cutoff = 0;
  assign cfg_deadline = 0;
  assign cfg_poll_period = 0;
  assign cfg_poll_words = 0;
  assign cfg_poll_limit = 0;
  assign cfg_stale_frames = 0;
  assign cfg_qw_allow = 0;
  assign cfg_abort_lead = 0;
  assign cfg_eqd_max = 0;
  assign cfg_resp_time = 0;
  assign cfg_profiles = 0;
  assign cfg_ovh_max = 0;
  assign cfg_pinned = 0;
  assign cfg_pin_order = 0;
  assign cfg_pin_count = 0;
  assign cfg_swap = 0;
  assign cfg_onu_changed = 0;
  assign rpt_sla_rd_gnt = 0;
  assign sla_rd_valid_dba = 0;
  assign sla_rd_valid_rpt = 0;
  assign sla_rd_data = 0;
  assign range_onu_rd_gnt = 0;
  assign onu_rd_valid_dba = 0;
  assign onu_rd_valid_range = 0;
  assign onu_rd_data = 0;
  assign dbg_req = 0;
  assign dbg_sel = 0;
  assign dbg_addr = 0;

endmodule
