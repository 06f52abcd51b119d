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
  wire rpt_take = rpt_op_valid && rpt_op_ready;
  wire acx_take = rpt_take || acx_dbg_take;
  wire [`PK_ALLOC_W-1:0] acx_take_addr = acx_dbg_take ? dbg_addr : rpt_op_addr;
  wire [`PK_OP_W-1:0] acx_take_code = acx_dbg_take ? `PK_OP_READ : rpt_op_code;

  assign rpt_op_ready = init_done_reg && !dba_active && !dba_rd_reg && !acx_dbg_take;

  wire acx_rd_en = dba_rd_reg || acx_take;
  wire [`PK_ALLOC_W-1:0] acx_rd_addr = dba_rd_reg ? dba_rd_addr_reg : acx_take_addr;
  wire [ACX_W-1:0] acx_rd_data;

  // Allocation context write port and its last two writes
  reg acx_s4_valid_reg;
  reg acx_s4_write_reg;
  reg [`PK_ALLOC_W-1:0] acx_s4_addr_reg;
  reg [ACX_W-1:0] acx_s4_data_reg;

  wire acx_s4_wr = acx_s4_valid_reg && acx_s4_write_reg;
  wire acx_wr_en = sweep_reg || dba_wr_en || acx_s4_wr;
  wire [`PK_ALLOC_W-1:0] acx_wr_addr = sweep_reg ? sweep_addr_reg :
      (dba_wr_en ? dba_wr_addr : acx_s4_addr_reg);
  wire [ACX_W-1:0] acx_wr_data = sweep_reg ? {ACX_W{1'b0}} :
      (dba_wr_en ? dba_wr_data : acx_s4_data_reg);

  reg acx_w1_en_reg;
  reg [`PK_ALLOC_W-1:0] acx_w1_addr_reg;
  reg [ACX_W-1:0] acx_w1_data_reg;
  reg [ACX_W-1:0] acx_w2_data_reg;

  always @(posedge clk) begin
    if (rst) acx_w1_en_reg <= 1'b0;
    else acx_w1_en_reg <= acx_wr_en;
    acx_w1_addr_reg <= acx_wr_addr;
    acx_w1_data_reg <= acx_wr_data;
    acx_w2_data_reg <= acx_w1_data_reg;
  end

  pk_ram_1r1w #(
      .DEPTH(`PK_NUM_ALLOC),
      .WIDTH(ACX_W)
  ) u_acx_ram (
      .clk    (clk),
      .wr_en  (acx_wr_en),
      .wr_addr(acx_wr_addr),
      .wr_data(acx_wr_data),
      .rd_en  (acx_rd_en),
      .rd_addr(acx_rd_addr),
      .rd_data(acx_rd_data)
  );

  assign dba_rd_data = acx_rd_data;

  // ALLOCATION CONTEXT STAGE 1
  reg                   acx_s1_valid_reg;
  reg                   acx_s1_dbg_reg;
  reg [`PK_ALLOC_W-1:0] acx_s1_addr_reg;
  reg [   `PK_OP_W-1:0] acx_s1_code_reg;
  reg [           42:0] acx_s1_arg_reg;  // frame 42:27, tag and occupancy 26:0

  always @(posedge clk) begin
    if (rst) acx_s1_valid_reg <= 1'b0;
    else acx_s1_valid_reg <= acx_take;
    acx_s1_dbg_reg  <= acx_dbg_take;
    acx_s1_addr_reg <= acx_take_addr;
    acx_s1_code_reg <= acx_take_code;
    acx_s1_arg_reg  <= {rpt_op_arg[47:32], rpt_op_arg[26:0]};
  end

  // ALLOCATION CONTEXT STAGE 2
  reg                    acx_s2_valid_reg;
  reg                    acx_s2_dbg_reg;
  reg  [`PK_ALLOC_W-1:0] acx_s2_addr_reg;
  reg  [   `PK_OP_W-1:0] acx_s2_code_reg;
  reg  [           42:0] acx_s2_arg_reg;
  reg                    acx_s2_fwd_s3_reg;
  reg                    acx_s2_fwd_s4_reg;
  reg                    acx_s2_fwd_w1_reg;
  reg                    acx_s2_fwd_w2_reg;

  reg                    acx_s3_valid_reg;
  reg                    acx_s3_dbg_reg;
  reg                    acx_s3_late_reg;
  reg  [`PK_ALLOC_W-1:0] acx_s3_addr_reg;
  reg  [   `PK_OP_W-1:0] acx_s3_code_reg;
  reg  [           15:0] acx_s3_lrf_reg;
  reg  [      ACX_W-1:0] acx_s3_base_reg;
  reg  [     DIFF_W-1:0] acx_s3_sum_reg;
  reg  [     DIFF_W-1:0] acx_s3_carry_reg;

  wire                   acx_s2_write = acx_s2_valid_reg && (acx_s2_code_reg == `PK_OP_REPORT);
  wire                   acx_s3_write = acx_s3_valid_reg && (acx_s3_code_reg == `PK_OP_REPORT);

  // Every write the stage-2 read did not see, decided a cycle ahead
  always @(posedge clk) begin
    if (rst) acx_s2_valid_reg <= 1'b0;
    else acx_s2_valid_reg <= acx_s1_valid_reg;
    acx_s2_dbg_reg    <= acx_s1_dbg_reg;
    acx_s2_addr_reg   <= acx_s1_addr_reg;
    acx_s2_code_reg   <= acx_s1_code_reg;
    acx_s2_arg_reg    <= acx_s1_arg_reg;
    acx_s2_fwd_s3_reg <= acx_s2_write && (acx_s2_addr_reg == acx_s1_addr_reg);
    acx_s2_fwd_s4_reg <= acx_s3_write && (acx_s3_addr_reg == acx_s1_addr_reg);
    acx_s2_fwd_w1_reg <= acx_wr_en && (acx_wr_addr == acx_s1_addr_reg);
    acx_s2_fwd_w2_reg <= acx_w1_en_reg && (acx_w1_addr_reg == acx_s1_addr_reg);
  end

  reg [ACX_W-1:0] acx_s2_entry;

  always @(*) begin
    if (acx_s2_fwd_s3_reg) acx_s2_entry = acx_s3_base_reg;
    else if (acx_s2_fwd_s4_reg) acx_s2_entry = acx_s4_data_reg;
    else if (acx_s2_fwd_w1_reg) acx_s2_entry = acx_w1_data_reg;
    else if (acx_s2_fwd_w2_reg) acx_s2_entry = acx_w2_data_reg;
    else acx_s2_entry = acx_rd_data;
  end

  // History grants counted against the report
  wire [`PK_TAG_W-1:0] rpt_tag = acx_s2_arg_reg[26:24];
  wire [`PK_HIST_W-1:0] hist0 = acx_s2_entry[`PK_ACX_H0];
  wire [`PK_HIST_W-1:0] hist1 = acx_s2_entry[`PK_ACX_H1];
  wire [`PK_HIST_W-1:0] hist2 = acx_s2_entry[`PK_ACX_H2];
  wire [`PK_TAG_W-1:0] age0 = hist0[19:17] - rpt_tag;
  wire [`PK_TAG_W-1:0] age1 = hist1[19:17] - rpt_tag;
  wire [`PK_TAG_W-1:0] age2 = hist2[19:17] - rpt_tag;
  wire use0 = (age0 != 3'd0) && (age0 <= 3'd4);
  wire use1 = (age1 != 3'd0) && (age1 <= 3'd4);
  wire use2 = (age2 != 3'd0) && (age2 <= 3'd4);

  wire [DIFF_W-1:0] grant0 = use0 ? {{(DIFF_W - 17) {1'b0}}, hist0[16:0]} : {DIFF_W{1'b0}};
  wire [DIFF_W-1:0] grant1 = use1 ? {{(DIFF_W - 17) {1'b0}}, hist1[16:0]} : {DIFF_W{1'b0}};
  wire [DIFF_W-1:0] grant2 = use2 ? {{(DIFF_W - 17) {1'b0}}, hist2[16:0]} : {DIFF_W{1'b0}};
  wire [DIFF_W-1:0] occ_inv = ~{{(DIFF_W - `PK_OCC_W) {1'b0}}, acx_s2_arg_reg[23:0]};

  // Carry-save sum of ~Q and the three grants, added in stage 3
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

  always @(posedge clk) begin
    if (rst) acx_s3_valid_reg <= 1'b0;
    else acx_s3_valid_reg <= acx_s2_valid_reg;
    acx_s3_dbg_reg   <= acx_s2_dbg_reg;
    acx_s3_late_reg  <= acx_s2_fwd_s3_reg;
    acx_s3_addr_reg  <= acx_s2_addr_reg;
    acx_s3_code_reg  <= acx_s2_code_reg;
    acx_s3_lrf_reg   <= acx_s2_arg_reg[42:27];
    acx_s3_base_reg  <= acx_s2_entry;
    acx_s3_sum_reg   <= csa1_sum;
    acx_s3_carry_reg <= csa1_carry;
  end

  // ALLOCATION CONTEXT STAGE 3
  // The sum is H - Q - 1 and its complement is Q - H.
  wire [DIFF_W-1:0] acx_sum = acx_s3_sum_reg + acx_s3_carry_reg;
  wire [DIFF_W-1:0] acx_diff = ~acx_sum;
  wire [`PK_EST_W-1:0] acx_est = acx_diff[DIFF_W-1] ? {`PK_EST_W{1'b0}} : acx_diff[`PK_EST_W-1:0];

  // A report never changes the history, so only an op behind a report on the
  // same entry needs the late copy of the estimate.
  wire [ACX_W-1:0] acx_s3_entry = acx_s3_late_reg ? acx_s4_data_reg : acx_s3_base_reg;
  reg [ACX_W-1:0] acx_s3_result;

  always @(*) begin
    acx_s3_result = acx_s3_entry;
    if (acx_s3_code_reg == `PK_OP_REPORT) begin
      acx_s3_result[`PK_ACX_EST] = acx_est;
      acx_s3_result[`PK_ACX_LRF] = acx_s3_lrf_reg;
    end
  end

  always @(posedge clk) begin
    if (rst) acx_s4_valid_reg <= 1'b0;
    else acx_s4_valid_reg <= acx_s3_valid_reg;
    acx_s4_write_reg <= acx_s3_code_reg == `PK_OP_REPORT;
    acx_s4_addr_reg  <= acx_s3_addr_reg;
    acx_s4_data_reg  <= acx_s3_result;
  end

  // ONU CONTEXT ISSUE
  wire onu_take = onu_op_valid && onu_op_ready;
  wire ocx_take = onu_take || ocx_dbg_take;
  wire [`PK_ONU_W-1:0] ocx_take_addr = ocx_dbg_take ? dbg_addr[`PK_ONU_W-1:0] : onu_op_addr;
  wire [`PK_OP_W-1:0] ocx_take_code = ocx_dbg_take ? `PK_OP_READ : onu_op_code;

  assign onu_op_ready = init_done_reg && !ocx_dbg_take;

  wire [    OCX_W-1:0] ocx_rd_data;

  reg                  ocx_s4_valid_reg;
  reg                  ocx_s4_write_reg;
  reg                  ocx_s4_dbg_reg;
  reg  [`PK_ONU_W-1:0] ocx_s4_addr_reg;
  reg  [    OCX_W-1:0] ocx_s4_data_reg;

  wire                 ocx_s4_wr = ocx_s4_valid_reg && ocx_s4_write_reg;
  wire                 ocx_wr_en = sweep_onu || ocx_s4_wr;
  wire [`PK_ONU_W-1:0] ocx_wr_addr = sweep_reg ? sweep_addr_reg[`PK_ONU_W-1:0] : ocx_s4_addr_reg;
  wire [    OCX_W-1:0] ocx_wr_data = sweep_reg ? {OCX_W{1'b0}} : ocx_s4_data_reg;

  reg                  ocx_w1_en_reg;
  reg  [`PK_ONU_W-1:0] ocx_w1_addr_reg;
  reg  [    OCX_W-1:0] ocx_w1_data_reg;
  reg  [    OCX_W-1:0] ocx_w2_data_reg;

  always @(posedge clk) begin
    if (rst) ocx_w1_en_reg <= 1'b0;
    else ocx_w1_en_reg <= ocx_wr_en;
    ocx_w1_addr_reg <= ocx_wr_addr;
    ocx_w1_data_reg <= ocx_wr_data;
    ocx_w2_data_reg <= ocx_w1_data_reg;
  end

  pk_ram_1r1w #(
      .DEPTH(`PK_NUM_ONU),
      .WIDTH(OCX_W)
  ) u_ocx_ram (
      .clk    (clk),
      .wr_en  (ocx_wr_en),
      .wr_addr(ocx_wr_addr),
      .wr_data(ocx_wr_data),
      .rd_en  (ocx_take),
      .rd_addr(ocx_take_addr),
      .rd_data(ocx_rd_data)
  );

  // ONU CONTEXT STAGE 1
  reg                 ocx_s1_valid_reg;
  reg                 ocx_s1_dbg_reg;
  reg [`PK_ONU_W-1:0] ocx_s1_addr_reg;
  reg [ `PK_OP_W-1:0] ocx_s1_code_reg;
  reg [         63:0] ocx_s1_arg_reg;

  always @(posedge clk) begin
    if (rst) ocx_s1_valid_reg <= 1'b0;
    else ocx_s1_valid_reg <= ocx_take;
    ocx_s1_dbg_reg  <= ocx_dbg_take;
    ocx_s1_addr_reg <= ocx_take_addr;
    ocx_s1_code_reg <= ocx_take_code;
    ocx_s1_arg_reg  <= onu_op_arg;
  end

  // ONU CONTEXT STAGE 2
  reg ocx_s2_valid_reg;
  reg ocx_s2_dbg_reg;
  reg [`PK_ONU_W-1:0] ocx_s2_addr_reg;
  reg [`PK_OP_W-1:0] ocx_s2_code_reg;
  reg [63:0] ocx_s2_arg_reg;
  reg ocx_s2_fwd_s3_reg;
  reg ocx_s2_fwd_s4_reg;
  reg ocx_s2_fwd_w1_reg;
  reg ocx_s2_fwd_w2_reg;

  reg ocx_s3_valid_reg;
  reg ocx_s3_dbg_reg;
  reg ocx_s3_late_reg;
  reg [`PK_ONU_W-1:0] ocx_s3_addr_reg;
  reg [`PK_OP_W-1:0] ocx_s3_code_reg;
  reg [63:0] ocx_s3_arg_reg;
  reg [OCX_W-1:0] ocx_s3_base_reg;

  wire ocx_s2_write = ocx_s2_valid_reg && (ocx_s2_code_reg != `PK_OP_READ) &&
      (ocx_s2_code_reg != `PK_OP_NONE);
  wire ocx_s3_write = ocx_s3_valid_reg && (ocx_s3_code_reg != `PK_OP_READ) &&
      (ocx_s3_code_reg != `PK_OP_NONE);

  always @(posedge clk) begin
    if (rst) ocx_s2_valid_reg <= 1'b0;
    else ocx_s2_valid_reg <= ocx_s1_valid_reg;
    ocx_s2_dbg_reg    <= ocx_s1_dbg_reg;
    ocx_s2_addr_reg   <= ocx_s1_addr_reg;
    ocx_s2_code_reg   <= ocx_s1_code_reg;
    ocx_s2_arg_reg    <= ocx_s1_arg_reg;
    ocx_s2_fwd_s3_reg <= ocx_s2_write && (ocx_s2_addr_reg == ocx_s1_addr_reg);
    ocx_s2_fwd_s4_reg <= ocx_s3_write && (ocx_s3_addr_reg == ocx_s1_addr_reg);
    ocx_s2_fwd_w1_reg <= ocx_wr_en && (ocx_wr_addr == ocx_s1_addr_reg);
    ocx_s2_fwd_w2_reg <= ocx_w1_en_reg && (ocx_w1_addr_reg == ocx_s1_addr_reg);
  end

  reg [OCX_W-1:0] ocx_s2_entry;

  always @(*) begin
    if (ocx_s2_fwd_s4_reg) ocx_s2_entry = ocx_s4_data_reg;
    else if (ocx_s2_fwd_w1_reg) ocx_s2_entry = ocx_w1_data_reg;
    else if (ocx_s2_fwd_w2_reg) ocx_s2_entry = ocx_w2_data_reg;
    else ocx_s2_entry = ocx_rd_data;
  end

  always @(posedge clk) begin
    if (rst) ocx_s3_valid_reg <= 1'b0;
    else ocx_s3_valid_reg <= ocx_s2_valid_reg;
    ocx_s3_dbg_reg  <= ocx_s2_dbg_reg;
    ocx_s3_late_reg <= ocx_s2_fwd_s3_reg;
    ocx_s3_addr_reg <= ocx_s2_addr_reg;
    ocx_s3_code_reg <= ocx_s2_code_reg;
    ocx_s3_arg_reg  <= ocx_s2_arg_reg;
    ocx_s3_base_reg <= ocx_s2_entry;
  end

  // ONU CONTEXT STAGE 3
  wire [OCX_W-1:0] ocx_s3_entry = ocx_s3_late_reg ? ocx_s4_data_reg : ocx_s3_base_reg;
  wire [15:0] ocx_drift = ocx_s3_entry[`PK_OCX_DRIFT] + ocx_s3_arg_reg[15:0];
  reg [OCX_W-1:0] ocx_s3_result;

  always @(*) begin
    ocx_s3_result = ocx_s3_entry;
    case (ocx_s3_code_reg)
      `PK_OP_WRITE: ocx_s3_result = ocx_s3_arg_reg;
      `PK_OP_SET_EQD: ocx_s3_result[`PK_OCX_EQD] = ocx_s3_arg_reg[`PK_EQD_W-1:0];
      `PK_OP_SET_STATE: ocx_s3_result[`PK_OCX_STATE] = ocx_s3_arg_reg[2:0];
      `PK_OP_ADD_DRIFT: ocx_s3_result[`PK_OCX_DRIFT] = ocx_drift;
      default: ocx_s3_result = ocx_s3_entry;
    endcase
  end

  always @(posedge clk) begin
    if (rst) ocx_s4_valid_reg <= 1'b0;
    else ocx_s4_valid_reg <= ocx_s3_valid_reg;
    ocx_s4_write_reg <= (ocx_s3_code_reg != `PK_OP_READ) && (ocx_s3_code_reg != `PK_OP_NONE);
    ocx_s4_dbg_reg   <= ocx_s3_dbg_reg;
    ocx_s4_addr_reg  <= ocx_s3_addr_reg;
    ocx_s4_data_reg  <= ocx_s3_result;
  end

  assign onu_op_rvalid = ocx_s4_valid_reg && !ocx_s4_dbg_reg;
  assign onu_op_rdata  = ocx_s4_data_reg;

  // DEBUG ANSWER
  reg  [ACX_W-1:0] dbg_rdata_reg;

  wire             acx_dbg_done = acx_s3_valid_reg && acx_s3_dbg_reg;
  wire             ocx_dbg_done = ocx_s3_valid_reg && ocx_s3_dbg_reg;

  always @(posedge clk) begin
    if (rst) dbg_ack_reg <= 1'b0;
    else dbg_ack_reg <= acx_dbg_done || ocx_dbg_done;
    dbg_rdata_reg <= ocx_dbg_done ? {{(ACX_W - OCX_W) {1'b0}}, ocx_s3_result} : acx_s3_result;
  end

  assign dbg_ack   = dbg_ack_reg;
  assign dbg_rdata = dbg_rdata_reg;

endmodule
