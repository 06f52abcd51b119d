// Port skeleton, body to be written.
`include "pk_defs.vh"

module pk_rpt (
    input  wire  clk,
    input  wire  rst,
    input  wire  sys_ready,
    input  wire  s_rpt_tvalid,
    output wire  s_rpt_tready,
    input  wire [`PK_STREAM_W-1:0] s_rpt_tdata,
    input  wire [`PK_FRAME_W-1:0] tb_frame,
    input  wire  tb_cutoff,
    input  wire  tb_slip,
    input  wire [`PK_NUM_ONU-1:0] onu_active,
    output wire  sla_rd_en,
    output wire [`PK_ALLOC_W-1:0] sla_rd_addr,
    input  wire  sla_rd_gnt,
    input  wire  sla_rd_valid,
    input  wire [127:0] sla_rd_data,
    output wire  ctx_op_valid,
    input  wire  ctx_op_ready,
    output wire [`PK_ALLOC_W-1:0] ctx_op_addr,
    output wire [`PK_OP_W-1:0] ctx_op_code,
    output wire [63:0] ctx_op_arg,
    input  wire  dba_done,
    output wire  rpt_drained,
    output wire  rpt_init_done,
    output wire  ev_accepted,
    output wire [`PK_DROP_N-1:0] ev_drop
);

  assign s_rpt_tready = 0;
  assign sla_rd_en = 0;
  assign sla_rd_addr = 0;
  assign ctx_op_valid = 0;
  assign ctx_op_addr = 0;
  assign ctx_op_code = 0;
  assign ctx_op_arg = 0;
  assign rpt_drained = 0;
  assign rpt_init_done = 0;
  assign ev_accepted = 0;
  assign ev_drop = 0;

endmodule
