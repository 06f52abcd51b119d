// Port skeleton, body to be written.
`include "pk_defs.vh"

module pk_dba (
    input  wire  clk,
    input  wire  rst,
    output wire  dba_init_done,
    input  wire [`PK_FRAME_W-1:0] tb_frame,
    input  wire  tb_cutoff,
    input  wire [1:0] tb_mod3,
    input  wire  tb_slip,
    input  wire  run_start,
    input  wire [255:0] cfg_profiles,
    input  wire [9:0] cfg_ovh_max,
    input  wire [7:0] cfg_poll_period,
    input  wire [15:0] cfg_poll_words,
    input  wire [7:0] cfg_poll_limit,
    input  wire [7:0] cfg_stale_frames,
    input  wire [`PK_NUM_ONU-1:0] grant_en,
    output wire  sla_rd_en,
    output wire [`PK_ALLOC_W-1:0] sla_rd_addr,
    input  wire  sla_rd_valid,
    input  wire [127:0] sla_rd_data,
    output wire  onu_rd_en,
    output wire [`PK_ONU_W-1:0] onu_rd_addr,
    input  wire  onu_rd_valid,
    input  wire [63:0] onu_rd_data,
    output wire  ctx_active,
    output wire  ctx_gap,
    output wire  ctx_rd_en,
    output wire [`PK_ALLOC_W-1:0] ctx_rd_addr,
    input  wire [127:0] ctx_rd_data,
    output wire  ctx_wr_en,
    output wire [`PK_ALLOC_W-1:0] ctx_wr_addr,
    output wire [127:0] ctx_wr_data,
    input  wire  cap_valid,
    input  wire [`PK_WORD_W-1:0] cap_free_words,
    input  wire [5:0] cap_obstacles,
    input  wire [5:0] cap_pinned,
    output wire  gnt_valid,
    output wire [`PK_ONU_W-1:0] gnt_onu,
    output wire [`PK_ALLOC_W-1:0] gnt_alloc,
    output wire [`PK_GRANT_W-1:0] gnt_words,
    output wire [`PK_PROF_W-1:0] gnt_prof,
    output wire  gnt_first,
    output wire  gnt_last,
    output wire  dba_busy,
    output wire  dba_done,
    output wire  ev_stale,
    output wire  ev_cut
);

  assign dba_init_done = 0;
  assign sla_rd_en = 0;
  assign sla_rd_addr = 0;
  assign onu_rd_en = 0;
  assign onu_rd_addr = 0;
  assign ctx_active = 0;
  assign ctx_gap = 0;
  assign ctx_rd_en = 0;
  assign ctx_rd_addr = 0;
  assign ctx_wr_en = 0;
  assign ctx_wr_addr = 0;
  assign ctx_wr_data = 0;
  assign gnt_valid = 0;
  assign gnt_onu = 0;
  assign gnt_alloc = 0;
  assign gnt_words = 0;
  assign gnt_prof = 0;
  assign gnt_first = 0;
  assign gnt_last = 0;
  assign dba_busy = 0;
  assign dba_done = 0;
  assign ev_stale = 0;
  assign ev_cut = 0;

endmodule
