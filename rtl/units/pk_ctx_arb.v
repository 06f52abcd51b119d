// Merges the ranging and monitor ONU-context ops onto the one op port.
`include "pk_defs.vh"

module pk_ctx_arb (
    input  wire                 clk,
    input  wire                 rst,
    input  wire                 range_op_valid,
    output wire                 range_op_ready,
    input  wire [`PK_ONU_W-1:0] range_op_addr,
    input  wire [ `PK_OP_W-1:0] range_op_code,
    input  wire [         63:0] range_op_arg,
    output wire                 range_op_rvalid,
    output wire [         63:0] range_op_rdata,
    input  wire                 mon_op_valid,
    output wire                 mon_op_ready,
    input  wire [`PK_ONU_W-1:0] mon_op_addr,
    input  wire [ `PK_OP_W-1:0] mon_op_code,
    input  wire [         63:0] mon_op_arg,
    output wire                 mon_op_rvalid,
    output wire [         63:0] mon_op_rdata,
    output wire                 onu_op_valid,
    input  wire                 onu_op_ready,
    output wire [`PK_ONU_W-1:0] onu_op_addr,
    output wire [ `PK_OP_W-1:0] onu_op_code,
    output wire [         63:0] onu_op_arg,
    input  wire                 onu_op_rvalid,
    input  wire [         63:0] onu_op_rdata
);

  localparam integer OWNER_DEPTH = 8;  // above the ops the pipeline can hold
  localparam OWNER_RANGE = 1'b0;
  localparam OWNER_MON = 1'b1;

  // ROUND ROBIN
  // The client that was not served last goes first when both ask.
  reg  last_mon_reg;

  wire owner_ready;
  wire pick_mon = mon_op_valid & (~range_op_valid | ~last_mon_reg);
  wire issue = (range_op_valid | mon_op_valid) & onu_op_ready & owner_ready;

  always @(posedge clk) begin
    if (rst) last_mon_reg <= 1'b0;
    else if (issue) last_mon_reg <= pick_mon;
  end

  assign onu_op_valid   = (range_op_valid | mon_op_valid) & owner_ready;
  assign onu_op_addr    = pick_mon ? mon_op_addr : range_op_addr;
  assign onu_op_code    = pick_mon ? mon_op_code : range_op_code;
  assign onu_op_arg     = pick_mon ? mon_op_arg : range_op_arg;
  assign range_op_ready = onu_op_ready & owner_ready & ~pick_mon;
  assign mon_op_ready   = onu_op_ready & owner_ready & pick_mon;

  // OWNERS OF THE OPS IN FLIGHT
  wire owner_valid;
  wire owner;
  wire [$clog2(OWNER_DEPTH+1)-1:0] owner_count;

  pk_fifo #(
      .DEPTH(OWNER_DEPTH),
      .WIDTH(1)
  ) u_owner (
      .clk      (clk),
      .rst      (rst),
      .in_valid (issue),
      .in_data  (pick_mon),
      .in_ready (owner_ready),
      .out_valid(owner_valid),
      .out_data (owner),
      .out_ready(onu_op_rvalid),
      .count    (owner_count)
  );

  assign range_op_rvalid = onu_op_rvalid & owner_valid & (owner == OWNER_RANGE);
  assign mon_op_rvalid   = onu_op_rvalid & owner_valid & (owner == OWNER_MON);
  assign range_op_rdata  = onu_op_rdata;
  assign mon_op_rdata    = onu_op_rdata;

  wire unused_ok = ^owner_count;

endmodule
