// Granted and received words per allocation, with the firmware window.
`include "pk_defs.vh"

module pk_stat (
    input  wire                     clk,
    input  wire                     rst,
    output wire                     stat_init_done,
    input  wire                     map_valid,
    input  wire                     map_ready,
    input  wire [ `PK_STREAM_W-1:0] map_data,
    input  wire                     rx_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // the ring slot and index name the records
    input  wire [    `PK_ONU_W-1:0] rx_onu,
    input  wire [    `PK_TAG_W-1:0] rx_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [              1:0] rx_slot,
    input  wire [`PK_REC_CNT_W-1:0] rx_first,
    input  wire [ `PK_ACOUNT_W-1:0] rx_count,
    output wire                     ring_rd_en,
    output wire [              1:0] ring_rd_slot,
    output wire [`PK_REC_CNT_W-1:0] ring_rd_index,
    input  wire                     ring_rd_gnt,
    input  wire [ `PK_STREAM_W-1:0] ring_rd_data,
    input  wire                     stat_req,
    input  wire [              1:0] stat_op,
    input  wire [  `PK_ALLOC_W-1:0] stat_index,
    input  wire                     stat_sel,
    output wire                     stat_ack,
    output wire [   `PK_STAT_W-1:0] stat_rdata,
    output wire                     stat_busy
);

  localparam ENTRY_W = 2 * `PK_STAT_W;  // granted in 47:0, received in 95:48
  localparam INFO_W = 2 + 1 + `PK_GRANT_W;

  localparam [1:0] K_ADD = 2'd0;
  localparam [1:0] K_READ = 2'd1;
  localparam [1:0] K_CLEAR = 2'd2;

  localparam [1:0] OP_READ = 2'd0;
  localparam [1:0] OP_CLEAR_ALL = 2'd2;

  localparam LAST_I = `PK_NUM_ALLOC - 1;
  localparam [`PK_ALLOC_W-1:0] LAST_ALLOC = LAST_I[`PK_ALLOC_W-1:0];

  // UPDATE SOURCES
  wire gnt_valid;
  wire [`PK_ALLOC_W-1:0] gnt_alloc;
  wire [`PK_GRANT_W-1:0] gnt_words;
  wire gnt_ready;
  /* verilator lint_off UNUSEDSIGNAL */  // watched by the bound checker
  wire gnt_overflow;
  wire rcv_valid;
  wire [`PK_ALLOC_W-1:0] rcv_alloc;
  wire [`PK_GRANT_W-1:0] rcv_words;
  wire rcv_ready;
  wire rcv_overflow;
  /* verilator lint_on UNUSEDSIGNAL */

  pk_stat_gnt u_gnt (
      .clk      (clk),
      .rst      (rst),
      .map_valid(map_valid),
      .map_ready(map_ready),
      .map_data (map_data),
      .upd_valid(gnt_valid),
      .upd_alloc(gnt_alloc),
      .upd_words(gnt_words),
      .upd_ready(gnt_ready),
      .overflow (gnt_overflow)
  );

  pk_stat_rx u_rx (
      .clk          (clk),
      .rst          (rst),
      .rx_valid     (rx_valid),
      .rx_slot      (rx_slot),
      .rx_first     (rx_first),
      .rx_count     (rx_count),
      .ring_rd_en   (ring_rd_en),
      .ring_rd_slot (ring_rd_slot),
      .ring_rd_index(ring_rd_index),
      .ring_rd_gnt  (ring_rd_gnt),
      .ring_rd_data (ring_rd_data),
      .upd_valid    (rcv_valid),
      .upd_alloc    (rcv_alloc),
      .upd_words    (rcv_words),
      .upd_ready    (rcv_ready),
      .overflow     (rcv_overflow)
  );

  // SWEEP
  // Reset and a clear-all both write zeros over the table, one entry per cycle.
  reg sweep_reg;
  reg [`PK_ALLOC_W-1:0] sweep_addr_reg;
  reg init_done_reg;
  reg ack_reg;
  reg fw_wait_reg;

  wire fw_new = stat_req && !fw_wait_reg && !ack_reg && !sweep_reg;
  wire fw_clear_all = fw_new && (stat_op == OP_CLEAR_ALL);
  wire fw_issue = fw_new && (stat_op != OP_CLEAR_ALL);

  always @(posedge clk) begin
    if (rst) begin
      sweep_reg      <= 1'b1;
      sweep_addr_reg <= {`PK_ALLOC_W{1'b0}};
      init_done_reg  <= 1'b0;
    end else if (sweep_reg) begin
      sweep_addr_reg <= sweep_addr_reg + 1'b1;
      if (sweep_addr_reg == LAST_ALLOC) begin
        sweep_reg     <= 1'b0;
        init_done_reg <= 1'b1;
      end
    end else if (fw_clear_all) begin
      sweep_reg <= 1'b1;
    end
  end

  // OP SELECT
  // Sweep first, then firmware, then received and granted words.
  reg                   op_valid;
  reg [`PK_ALLOC_W-1:0] op_addr;
  reg [     INFO_W-1:0] op_info;

  assign rcv_ready = !sweep_reg && !fw_issue;
  assign gnt_ready = rcv_ready && !rcv_valid;

  always @(*) begin
    op_valid = 1'b1;
    op_addr  = sweep_addr_reg;
    op_info  = {K_CLEAR, 1'b0, {`PK_GRANT_W{1'b0}}};
    if (sweep_reg) begin
      op_addr = sweep_addr_reg;
    end else if (fw_issue) begin
      op_addr = stat_index;
      op_info = {(stat_op == OP_READ) ? K_READ : K_CLEAR, stat_sel, {`PK_GRANT_W{1'b0}}};
    end else if (rcv_valid) begin
      op_addr = rcv_alloc;
      op_info = {K_ADD, 1'b1, rcv_words};
    end else if (gnt_valid) begin
      op_addr = gnt_alloc;
      op_info = {K_ADD, 1'b0, gnt_words};
    end else begin
      op_valid = 1'b0;
    end
  end

  // COUNTER TABLE
  wire               mod_valid;
  wire [ INFO_W-1:0] mod_info;
  wire [ENTRY_W-1:0] mod_data;
  reg  [ENTRY_W-1:0] mod_result;

  /* verilator lint_off PINCONNECTEMPTY */
  pk_rmw #(
      .DEPTH(`PK_NUM_ALLOC),
      .WIDTH(ENTRY_W),
      .OP_W (INFO_W)
  ) u_rmw (
      .clk        (clk),
      .rst        (rst),
      .op_valid   (op_valid),
      .op_addr    (op_addr),
      .op_write   (op_info[INFO_W-1-:2] != K_READ),
      .op_info    (op_info),
      .ext_rd_en  (1'b0),
      .ext_rd_addr({`PK_ALLOC_W{1'b0}}),
      .rd_data    (),
      .ext_wr_en  (1'b0),
      .ext_wr_addr({`PK_ALLOC_W{1'b0}}),
      .ext_wr_data({ENTRY_W{1'b0}}),
      .early_valid(),
      .early_info (),
      .early_data (),
      .mod_valid  (mod_valid),
      .mod_addr   (),
      .mod_write  (),
      .mod_info   (mod_info),
      .mod_data   (mod_data),
      .mod_result (mod_result),
      .res_valid  (),
      .res_addr   (),
      .res_write  (),
      .res_info   (),
      .res_data   ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // MODIFY
  // The addend is at most 17 bits wide, so the sum is a short add and an increment of the top.
  wire [1:0] mod_kind = mod_info[INFO_W-1-:2];
  wire mod_sel = mod_info[`PK_GRANT_W];
  wire [`PK_GRANT_W-1:0] mod_words = mod_info[`PK_GRANT_W-1:0];
  wire [`PK_STAT_W-1:0] mod_half = mod_sel ? mod_data[ENTRY_W-1-:`PK_STAT_W] : mod_data[`PK_STAT_W-1:0];
  wire [`PK_STAT_W:0] mod_sum = {1'b0, mod_half} + {{(`PK_STAT_W + 1 - `PK_GRANT_W) {1'b0}}, mod_words};
  wire [`PK_STAT_W-1:0] mod_sat = mod_sum[`PK_STAT_W] ? {`PK_STAT_W{1'b1}} : mod_sum[`PK_STAT_W-1:0];

  always @(*) begin
    if (mod_kind == K_CLEAR) mod_result = {ENTRY_W{1'b0}};
    else if (mod_sel) mod_result = {mod_sat, mod_data[`PK_STAT_W-1:0]};
    else mod_result = {mod_data[ENTRY_W-1-:`PK_STAT_W], mod_sat};
  end

  // FIRMWARE ANSWER
  // A read answers with the counter as its modify step sees it. Clears answer once issued.
  reg [`PK_STAT_W-1:0] rdata_reg;
  wire read_done = mod_valid && (mod_kind == K_READ);

  always @(posedge clk) begin
    if (rst) begin
      ack_reg     <= 1'b0;
      fw_wait_reg <= 1'b0;
      rdata_reg   <= {`PK_STAT_W{1'b0}};
    end else begin
      ack_reg <= (fw_new && (stat_op != OP_READ)) || read_done;
      if (fw_new && (stat_op == OP_READ)) fw_wait_reg <= 1'b1;
      else if (read_done) fw_wait_reg <= 1'b0;
      if (read_done) rdata_reg <= mod_half;
    end
  end

  // OUTPUTS
  assign stat_init_done = init_done_reg;
  assign stat_ack       = ack_reg;
  assign stat_rdata     = rdata_reg;
  assign stat_busy      = sweep_reg;

endmodule
