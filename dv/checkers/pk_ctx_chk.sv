// Assertions on the context ports and the pipeline hazards of pk_ctx.
module pk_ctx_chk (
    input logic clk,
    input logic rst,
    input logic ctx_init_done,
    input logic rpt_op_valid,
    input logic rpt_op_ready,
    input logic dba_active,
    input logic dba_rd_en,
    input logic dba_wr_en,
    input logic onu_op_valid,
    input logic onu_op_ready,
    input logic onu_op_rvalid,
    input logic dbg_req,
    input logic dbg_ack,
    input logic acx_take,
    input logic dba_rd_reg
);

  // CLIENT PORTS
  a_rpt_after_sweep :
  assert property (@(posedge clk) disable iff (rst) rpt_op_valid && rpt_op_ready |-> ctx_init_done);

  a_rpt_not_in_run :
  assert property (@(posedge clk) disable iff (rst) rpt_op_ready |-> !dba_active);

  a_onu_after_sweep :
  assert property (@(posedge clk) disable iff (rst) onu_op_ready |-> ctx_init_done);

  a_onu_result :
  assert property (@(posedge clk) disable iff (rst)
    onu_op_valid && onu_op_ready |-> ##4 onu_op_rvalid);

  a_init_stays :
  assert property (@(posedge clk) disable iff (rst) ctx_init_done |=> ctx_init_done);

  // DEBUG PORT
  a_dbg_ack_pulse :
  assert property (@(posedge clk) disable iff (rst) dbg_ack |=> !dbg_ack);

  a_dbg_ack_req :
  assert property (@(posedge clk) disable iff (rst) dbg_ack |-> dbg_req);

  // DBA PORT
  a_dba_after_sweep :
  assert property (@(posedge clk) disable iff (rst) dba_rd_en || dba_wr_en |-> ctx_init_done);

  a_read_port_alone :
  assert property (@(posedge clk) disable iff (rst) !(dba_rd_reg && acx_take));


  // COVERAGE
  c_ctx_dbg_in_run :
  cover property (@(posedge clk) disable iff (rst) dbg_ack && dba_active);
  c_ctx_rpt_held :
  cover property (@(posedge clk) disable iff (rst) rpt_op_valid && !rpt_op_ready && ctx_init_done);

endmodule

bind pk_ctx pk_ctx_chk u_pk_ctx_chk (
    .clk          (clk),
    .rst          (rst),
    .ctx_init_done(ctx_init_done),
    .rpt_op_valid (rpt_op_valid),
    .rpt_op_ready (rpt_op_ready),
    .dba_active   (dba_active),
    .dba_rd_en    (dba_rd_en),
    .dba_wr_en    (dba_wr_en),
    .onu_op_valid (onu_op_valid),
    .onu_op_ready (onu_op_ready),
    .onu_op_rvalid(onu_op_rvalid),
    .dbg_req      (dbg_req),
    .dbg_ack      (dbg_ack),
    .acx_take     (acx_take),
    .dba_rd_reg   (dba_rd_reg)
);
