// Port skeleton, body to be written.
`include "pk_defs.vh"

module pk_range (
    input  wire  clk,
    input  wire  rst,
    output wire  range_init_done,
    input  wire [`PK_FRAME_W-1:0] tb_frame,
    input  wire  tb_cutoff,
    input  wire  cfg_swap,
    input  wire [`PK_NUM_ONU-1:0] cfg_onu_changed,
    output wire  onu_rd_en,
    output wire [`PK_ONU_W-1:0] onu_rd_addr,
    input  wire  onu_rd_gnt,
    input  wire  onu_rd_valid,
    input  wire [63:0] onu_rd_data,
    output wire  ctx_op_valid,
    input  wire  ctx_op_ready,
    output wire [`PK_ONU_W-1:0] ctx_op_addr,
    output wire [`PK_OP_W-1:0] ctx_op_code,
    output wire [63:0] ctx_op_arg,
    input  wire  ctx_op_rvalid,
    input  wire [63:0] ctx_op_rdata,
    output wire [`PK_NUM_ONU-1:0] onu_active,
    output wire [`PK_NUM_ONU-1:0] grant_en,
    output wire  eqd_valid,
    input  wire  eqd_ready,
    output wire [`PK_ONU_W-1:0] eqd_onu,
    output wire [`PK_EQD_W-1:0] eqd_value,
    input  wire  map_open,
    input  wire [`PK_TAG_W-1:0] map_tag,
    input  wire  done_valid,
    input  wire [`PK_TAG_W-1:0] done_tag,
    input  wire  done_aborted
);

  assign range_init_done = 0;
  assign onu_rd_en = 0;
  assign onu_rd_addr = 0;
  assign ctx_op_valid = 0;
  assign ctx_op_addr = 0;
  assign ctx_op_code = 0;
  assign ctx_op_arg = 0;
  assign onu_active = 0;
  assign grant_en = 0;
  assign eqd_valid = 0;
  assign eqd_onu = 0;
  assign eqd_value = 0;

endmodule
