// Allocation and ONU contexts, each behind a read-modify-write pipeline.
`include "pk_defs.vh"

module pk_ctx (
    input  wire                   clk,
    input  wire                   rst,
    output wire                   ctx_init_done,
    input  wire                   rpt_op_valid,
    output wire                   rpt_op_ready,
    input  wire [`PK_ALLOC_W-1:0] rpt_op_addr,
    input  wire [   `PK_OP_W-1:0] rpt_op_code,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [           63:0] rpt_op_arg,
    input  wire [`PK_FRAME_W-1:0] tb_frame,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                   dba_active,
    input  wire                   dba_gap,
    input  wire                   dba_rd_en,
    input  wire [`PK_ALLOC_W-1:0] dba_rd_addr,
    output wire [          127:0] dba_rd_data,
    input  wire                   dba_wr_en,
    input  wire [`PK_ALLOC_W-1:0] dba_wr_addr,
    input  wire [          127:0] dba_wr_data,
    input  wire                   onu_op_valid,
    output wire                   onu_op_ready,
    input  wire [  `PK_ONU_W-1:0] onu_op_addr,
    input  wire [   `PK_OP_W-1:0] onu_op_code,
    input  wire [           63:0] onu_op_arg,
    output wire                   onu_op_rvalid,
    output wire [           63:0] onu_op_rdata,
    input  wire                   dbg_req,
    input  wire                   dbg_sel,
    input  wire [`PK_ALLOC_W-1:0] dbg_addr,
    output wire                   dbg_ack,
    output wire [          127:0] dbg_rdata
);

  localparam ACX_W = 128;
  localparam OCX_W = 64;
  localparam DIFF_W = 26;  // occupancy less history, signed

  // RAM SWEEP
  reg                   sweep_reg;
  reg [`PK_ALLOC_W-1:0] sweep_addr_reg;
  reg                   init_done_reg;

  always @(posedge clk) begin
    if (rst) begin
      sweep_reg      <= 1'b1;
      sweep_addr_reg <= {`PK_ALLOC_W{1'b0}};
      init_done_reg  <= 1'b0;
    end else if (sweep_reg) begin
      sweep_addr_reg <= sweep_addr_reg + 1'b1;
      if (&sweep_addr_reg) begin
        sweep_reg     <= 1'b0;
        init_done_reg <= 1'b1;
      end
    end
  end

  wire sweep_onu = sweep_reg && (sweep_addr_reg < `PK_NUM_ONU);

  assign ctx_init_done = init_done_reg;

  // DEBUG READ ADMISSION
  reg dbg_busy_reg;
  reg dbg_ack_reg;
  reg dbg_ack_late_reg;
  reg dba_rd_reg;
  reg [`PK_ALLOC_W-1:0] dba_rd_addr_reg;

  wire acx_dbg_take = dbg_req && !dbg_sel && !dbg_busy_reg && init_done_reg &&
      (!dba_active || dba_gap) && !dba_rd_reg;
  wire ocx_dbg_take = dbg_req && dbg_sel && !dbg_busy_reg && init_done_reg;

  // The request stays high through the ack, so the next one is admitted two
  // cycles after it to avoid serving one request twice.
  always @(posedge clk) begin
    if (rst) begin
      dbg_busy_reg     <= 1'b0;
      dbg_ack_late_reg <= 1'b0;
    end else begin
      dbg_ack_late_reg <= dbg_ack_reg;
      if (acx_dbg_take || ocx_dbg_take) dbg_busy_reg <= 1'b1;
      else if (dbg_ack_late_reg) dbg_busy_reg <= 1'b0;
    end
  end

  // DBA READ PORT
  always @(posedge clk) begin
    if (rst) dba_rd_reg <= 1'b0;
    else dba_rd_reg <= dba_rd_en;
    dba_rd_addr_reg <= dba_rd_addr;
  end

  // ALLOCATION CONTEXT ISSUE
  localparam ACX_ARG_W = 55;  // history use 54:43, frame 42:27, tag and occupancy 26:0
  localparam ACX_INFO_W = 1 + `PK_OP_W + ACX_ARG_W;

  wire rpt_take = rpt_op_valid && rpt_op_ready;
  wire acx_take = rpt_take || acx_dbg_take;
  wire [`PK_ALLOC_W-1:0] acx_take_addr = acx_dbg_take ? dbg_addr : rpt_op_addr;
  wire [`PK_OP_W-1:0] acx_take_code = acx_dbg_take ? `PK_OP_READ : rpt_op_code;
  wire [ACX_INFO_W-1:0] acx_take_info = {
    acx_dbg_take, acx_take_code, rpt_op_arg[59:32], rpt_op_arg[26:0]
  };

  assign rpt_op_ready = init_done_reg && !dba_active && !dba_rd_reg && !acx_dbg_take;

  wire acx_ext_wr_en = sweep_reg || dba_wr_en;
  wire [`PK_ALLOC_W-1:0] acx_ext_wr_addr = sweep_reg ? sweep_addr_reg : dba_wr_addr;
  wire [ACX_W-1:0] acx_ext_wr_data = sweep_reg ? {ACX_W{1'b0}} : dba_wr_data;

  wire acx_mod_valid;
  wire [ACX_INFO_W-1:0] acx_mod_info;
  wire [ACX_W-1:0] acx_mod_data;
  reg [ACX_W-1:0] acx_mod_result;

  // The early step reads only the history, the tag and the occupancy.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ACX_INFO_W-1:0] acx_early_info;
  wire [ACX_W-1:0] acx_early_data;
  wire acx_early_valid;
  wire [`PK_ALLOC_W-1:0] acx_mod_addr;
  wire acx_mod_write;
  wire acx_res_valid;
  wire [`PK_ALLOC_W-1:0] acx_res_addr;
  wire acx_res_write;
  wire [ACX_INFO_W-1:0] acx_res_info;
  wire [ACX_W-1:0] acx_res_data;
  /* verilator lint_on UNUSEDSIGNAL */

  pk_rmw #(
      .DEPTH(`PK_NUM_ALLOC),
      .WIDTH(ACX_W),
      .OP_W (ACX_INFO_W)
  ) u_acx (
      .clk        (clk),
      .rst        (rst),
      .op_valid   (acx_take),
      .op_addr    (acx_take_addr),
      .op_write   (acx_take_code == `PK_OP_REPORT),
      .op_info    (acx_take_info),
      .ext_rd_en  (dba_rd_reg),
      .ext_rd_addr(dba_rd_addr_reg),
      .rd_data    (dba_rd_data),
      .ext_wr_en  (acx_ext_wr_en),
      .ext_wr_addr(acx_ext_wr_addr),
      .ext_wr_data(acx_ext_wr_data),
      .early_valid(acx_early_valid),
      .early_info (acx_early_info),
      .early_data (acx_early_data),
      .mod_valid  (acx_mod_valid),
      .mod_addr   (acx_mod_addr),
      .mod_write  (acx_mod_write),
      .mod_info   (acx_mod_info),
      .mod_data   (acx_mod_data),
      .mod_result (acx_mod_result),
      .res_valid  (acx_res_valid),
      .res_addr   (acx_res_addr),
      .res_write  (acx_res_write),
      .res_info   (acx_res_info),
      .res_data   (acx_res_data)
  );

  // ALLOCATION CONTEXT EARLY STEP
  // A report never changes the history, so the early step may use the entry
  // of a report still ahead on the same entry.
  // pk_rpt has found which entries belong to frames F + 1 to F + 4 and the tag
  // each must then carry.
  wire [2:0] hist_use = acx_early_info[45:43];
  wire [8:0] hist_tag = acx_early_info[54:46];
  wire [`PK_HIST_W-1:0] hist0 = acx_early_data[`PK_ACX_H0];
  wire [`PK_HIST_W-1:0] hist1 = acx_early_data[`PK_ACX_H1];
  wire [`PK_HIST_W-1:0] hist2 = acx_early_data[`PK_ACX_H2];
  wire use0 = hist_use[0] && (hist0[19:17] == hist_tag[2:0]);
  wire use1 = hist_use[1] && (hist1[19:17] == hist_tag[5:3]);
  wire use2 = hist_use[2] && (hist2[19:17] == hist_tag[8:6]);

  wire [DIFF_W-1:0] grant0 = use0 ? {{(DIFF_W - 17) {1'b0}}, hist0[16:0]} : {DIFF_W{1'b0}};
  wire [DIFF_W-1:0] grant1 = use1 ? {{(DIFF_W - 17) {1'b0}}, hist1[16:0]} : {DIFF_W{1'b0}};
  wire [DIFF_W-1:0] grant2 = use2 ? {{(DIFF_W - 17) {1'b0}}, hist2[16:0]} : {DIFF_W{1'b0}};
  wire [DIFF_W-1:0] occ_inv = ~{{(DIFF_W - `PK_OCC_W) {1'b0}}, acx_early_info[23:0]};

  // Carry-save sum of ~Q and the three grants, added in the modify step
  wire [DIFF_W-1:0] csa0_sum = occ_inv ^ grant0 ^ grant1;
  wire [DIFF_W-1:0] csa0_carry = {
    (occ_inv[DIFF_W-2:0] & grant0[DIFF_W-2:0]) | (occ_inv[DIFF_W-2:0] & grant1[DIFF_W-2:0]) |
        (grant0[DIFF_W-2:0] & grant1[DIFF_W-2:0]),
    1'b0
  };
  wire [DIFF_W-1:0] csa1_sum = csa0_sum ^ csa0_carry ^ grant2;
  wire [DIFF_W-1:0] csa1_carry = {
    (csa0_sum[DIFF_W-2:0] & csa0_carry[DIFF_W-2:0]) | (csa0_sum[DIFF_W-2:0] & grant2[DIFF_W-2:0]) |
        (csa0_carry[DIFF_W-2:0] & grant2[DIFF_W-2:0]),
    1'b0
  };

  // The pipeline never stalls, so these line up with the modify step.
  reg [DIFF_W-1:0] acx_s3_sum_reg;
  reg [DIFF_W-1:0] acx_s3_carry_reg;

  always @(posedge clk) begin
    acx_s3_sum_reg   <= csa1_sum;
    acx_s3_carry_reg <= csa1_carry;
  end

  // ALLOCATION CONTEXT MODIFY STEP
  // The sum is H - Q - 1 and its complement is Q - H.
  wire [DIFF_W-1:0] acx_sum = acx_s3_sum_reg + acx_s3_carry_reg;
  wire [DIFF_W-1:0] acx_diff = ~acx_sum;
  wire [`PK_EST_W-1:0] acx_est = acx_diff[DIFF_W-1] ? {`PK_EST_W{1'b0}} : acx_diff[`PK_EST_W-1:0];

  wire acx_s3_dbg = acx_mod_info[ACX_INFO_W-1];
  wire [`PK_OP_W-1:0] acx_s3_code = acx_mod_info[ACX_ARG_W+:`PK_OP_W];

  always @(*) begin
    acx_mod_result = acx_mod_data;
    if (acx_s3_code == `PK_OP_REPORT) begin
      acx_mod_result[`PK_ACX_EST] = acx_est;
      acx_mod_result[`PK_ACX_LRF] = acx_mod_info[42:27];
    end
  end

  // ONU CONTEXT ISSUE
  localparam OCX_INFO_W = 1 + `PK_OP_W + 64;

  wire onu_take = onu_op_valid && onu_op_ready;
  wire ocx_take = onu_take || ocx_dbg_take;
  wire [`PK_ONU_W-1:0] ocx_take_addr = ocx_dbg_take ? dbg_addr[`PK_ONU_W-1:0] : onu_op_addr;
  wire [`PK_OP_W-1:0] ocx_take_code = ocx_dbg_take ? `PK_OP_READ : onu_op_code;
  wire ocx_take_write = (ocx_take_code != `PK_OP_READ) && (ocx_take_code != `PK_OP_NONE);

  assign onu_op_ready = init_done_reg && !ocx_dbg_take;

  wire ocx_mod_valid;
  wire [OCX_INFO_W-1:0] ocx_mod_info;
  wire [OCX_W-1:0] ocx_mod_data;
  reg [OCX_W-1:0] ocx_mod_result;
  wire ocx_res_valid;
  wire [OCX_INFO_W-1:0] ocx_res_info;

  /* verilator lint_off UNUSEDSIGNAL */
  wire [OCX_W-1:0] ocx_rd_data;
  wire ocx_early_valid;
  wire [OCX_INFO_W-1:0] ocx_early_info;
  wire [OCX_W-1:0] ocx_early_data;
  wire [`PK_ONU_W-1:0] ocx_mod_addr;
  wire ocx_mod_write;
  wire [`PK_ONU_W-1:0] ocx_res_addr;
  wire ocx_res_write;
  /* verilator lint_on UNUSEDSIGNAL */

  pk_rmw #(
      .DEPTH(`PK_NUM_ONU),
      .WIDTH(OCX_W),
      .OP_W (OCX_INFO_W)
  ) u_ocx (
      .clk        (clk),
      .rst        (rst),
      .op_valid   (ocx_take),
      .op_addr    (ocx_take_addr),
      .op_write   (ocx_take_write),
      .op_info    ({ocx_dbg_take, ocx_take_code, onu_op_arg}),
      .ext_rd_en  (1'b0),
      .ext_rd_addr({`PK_ONU_W{1'b0}}),
      .rd_data    (ocx_rd_data),
      .ext_wr_en  (sweep_onu),
      .ext_wr_addr(sweep_addr_reg[`PK_ONU_W-1:0]),
      .ext_wr_data({OCX_W{1'b0}}),
      .early_valid(ocx_early_valid),
      .early_info (ocx_early_info),
      .early_data (ocx_early_data),
      .mod_valid  (ocx_mod_valid),
      .mod_addr   (ocx_mod_addr),
      .mod_write  (ocx_mod_write),
      .mod_info   (ocx_mod_info),
      .mod_data   (ocx_mod_data),
      .mod_result (ocx_mod_result),
      .res_valid  (ocx_res_valid),
      .res_addr   (ocx_res_addr),
      .res_write  (ocx_res_write),
      .res_info   (ocx_res_info),
      .res_data   (onu_op_rdata)
  );

  // ONU CONTEXT MODIFY STEP
  wire [`PK_OP_W-1:0] ocx_s3_code = ocx_mod_info[64+:`PK_OP_W];
  wire [63:0] ocx_s3_arg = ocx_mod_info[63:0];
  wire [15:0] ocx_drift = ocx_mod_data[`PK_OCX_DRIFT] + ocx_s3_arg[15:0];
  wire [63:0] ocx_mon_result;

  pk_mon_op u_mon_op (
      .entry (ocx_mod_data),
      .arg   (ocx_s3_arg),
      .result(ocx_mon_result)
  );

  always @(*) begin
    ocx_mod_result = ocx_mod_data;
    case (ocx_s3_code)
      `PK_OP_WRITE: ocx_mod_result = ocx_s3_arg;
      `PK_OP_SET_EQD: ocx_mod_result[`PK_OCX_EQD] = ocx_s3_arg[`PK_EQD_W-1:0];
      `PK_OP_SET_STATE: ocx_mod_result[`PK_OCX_STATE] = ocx_s3_arg[2:0];
      `PK_OP_ADD_DRIFT: ocx_mod_result[`PK_OCX_DRIFT] = ocx_drift;
      `PK_OP_MON: ocx_mod_result = ocx_mon_result;
      default: ocx_mod_result = ocx_mod_data;
    endcase
  end

  assign onu_op_rvalid = ocx_res_valid && !ocx_res_info[OCX_INFO_W-1];

  // DEBUG ANSWER
  reg  [ACX_W-1:0] dbg_rdata_reg;

  wire             acx_dbg_done = acx_mod_valid && acx_s3_dbg;
  wire             ocx_dbg_done = ocx_mod_valid && ocx_mod_info[OCX_INFO_W-1];

  // The table window gets the entry fields only, so BLOCK, which the monitor keeps, reads 0.
  reg  [OCX_W-1:0] ocx_dbg_view;

  always @(*) begin
    ocx_dbg_view = {OCX_W{1'b0}};
    ocx_dbg_view[`PK_OCX_EQD] = ocx_mod_result[`PK_OCX_EQD];
    ocx_dbg_view[`PK_OCX_STATE] = ocx_mod_result[`PK_OCX_STATE];
    ocx_dbg_view[`PK_OCX_HELD] = ocx_mod_result[`PK_OCX_HELD];
    ocx_dbg_view[`PK_OCX_DRIFT] = ocx_mod_result[`PK_OCX_DRIFT];
    ocx_dbg_view[`PK_OCX_MISS] = ocx_mod_result[`PK_OCX_MISS];
    ocx_dbg_view[`PK_OCX_COUNT] = ocx_mod_result[`PK_OCX_COUNT];
  end

  always @(posedge clk) begin
    if (rst) dbg_ack_reg <= 1'b0;
    else dbg_ack_reg <= acx_dbg_done || ocx_dbg_done;
    dbg_rdata_reg <= ocx_dbg_done ? {{(ACX_W - OCX_W) {1'b0}}, ocx_dbg_view} : acx_mod_result;
  end

  assign dbg_ack   = dbg_ack_reg;
  assign dbg_rdata = dbg_rdata_reg;

endmodule
