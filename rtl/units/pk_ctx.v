// Port skeleton, body to be written.
`include "pk_defs.vh"

module pk_ctx (
    input  wire  clk,
    input  wire  rst,
    output wire  ctx_init_done,
    input  wire  rpt_op_valid,
    output wire  rpt_op_ready,
    input  wire [`PK_ALLOC_W-1:0] rpt_op_addr,
    input  wire [`PK_OP_W-1:0] rpt_op_code,
    input  wire [63:0] rpt_op_arg,
    input  wire [`PK_FRAME_W-1:0] tb_frame,
    input  wire  dba_active,
    input  wire  dba_gap,
    input  wire  dba_rd_en,
    input  wire [`PK_ALLOC_W-1:0] dba_rd_addr,
    output wire [127:0] dba_rd_data,
    input  wire  dba_wr_en,
    input  wire [`PK_ALLOC_W-1:0] dba_wr_addr,
    input  wire [127:0] dba_wr_data,
    input  wire  onu_op_valid,
    output wire  onu_op_ready,
    input  wire [`PK_ONU_W-1:0] onu_op_addr,
    input  wire [`PK_OP_W-1:0] onu_op_code,
    input  wire [63:0] onu_op_arg,
    output wire  onu_op_rvalid,
    output wire [63:0] onu_op_rdata,
    input  wire  dbg_req,
    input  wire  dbg_sel,
    input  wire [`PK_ALLOC_W-1:0] dbg_addr,
    output wire  dbg_ack,
    output wire [127:0] dbg_rdata
);

  assign ctx_init_done = 0;
  assign rpt_op_ready = 0;
  assign dba_rd_data = 0;
  assign onu_op_ready = 0;
  assign onu_op_rvalid = 0;
  assign onu_op_rdata = 0;
  assign dbg_ack = 0;
  assign dbg_rdata = 0;

endmodule
