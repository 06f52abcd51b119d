// EqD values, the two update queues and the buffers that feed the map.
`include "pk_defs.vh"

module pk_range_upd (
    input  wire                   clk,
    input  wire                   rst,
    input  wire                   val_wr_en,
    input  wire [  `PK_ONU_W-1:0] val_wr_onu,
    input  wire [  `PK_EQD_W-1:0] val_wr_data,
    input  wire                   q_push,
    input  wire [  `PK_ONU_W-1:0] q_push_onu,
    output wire                   q_in_ready,
    input  wire                   pq_push,
    input  wire [  `PK_ONU_W-1:0] pq_push_onu,
    output wire                   pq_in_ready,
    input  wire [`PK_NUM_ONU-1:0] want,
    input  wire [`PK_NUM_ONU-1:0] sendable,
    output wire                   fetch_drop,
    output wire                   fetch_rng,
    output wire [  `PK_ONU_W-1:0] fetch_onu,
    output wire                   head_leave,
    output wire                   head_sel,
    output wire [  `PK_ONU_W-1:0] head_onu,
    output wire                   send,
    input  wire                   map_open,
    output wire                   eqd_valid,
    input  wire                   eqd_ready,
    output wire [  `PK_ONU_W-1:0] eqd_onu,
    output wire [  `PK_EQD_W-1:0] eqd_value
);

  localparam N = `PK_NUM_ONU;
  localparam OW = `PK_ONU_W;
  localparam EW = `PK_EQD_W;
  localparam BUF_DEPTH = 4;

  integer          i;

  // EQD VALUES
  wire             val_rd_en;
  wire    [OW-1:0] val_rd_addr;
  wire    [EW-1:0] val_rd_data;

  pk_ram_1r1w #(
      .DEPTH(N),
      .WIDTH(EW)
  ) u_values (
      .clk    (clk),
      .wr_en  (val_wr_en),
      .wr_addr(val_wr_onu),
      .wr_data(val_wr_data),
      .rd_en  (val_rd_en),
      .rd_addr(val_rd_addr),
      .rd_data(val_rd_data)
  );

  // UPDATE QUEUES
  // Ranging results have their own queue and buffer, served first.
  wire          q_valid;
  wire [OW-1:0] q_onu;
  wire          q_pop;
  wire          pq_valid;
  wire [OW-1:0] pq_onu;
  wire          pq_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [   8:0] q_count;
  wire [   8:0] pq_count;
  /* verilator lint_on UNUSEDSIGNAL */

  pk_fifo #(
      .DEPTH(N),
      .WIDTH(OW)
  ) u_queue (
      .clk      (clk),
      .rst      (rst),
      .in_valid (q_push),
      .in_data  (q_push_onu),
      .in_ready (q_in_ready),
      .out_valid(q_valid),
      .out_data (q_onu),
      .out_ready(q_pop),
      .count    (q_count)
  );

  pk_fifo #(
      .DEPTH(N),
      .WIDTH(OW)
  ) u_pqueue (
      .clk      (clk),
      .rst      (rst),
      .in_valid (pq_push),
      .in_data  (pq_push_onu),
      .in_ready (pq_in_ready),
      .out_valid(pq_valid),
      .out_data (pq_onu),
      .out_ready(pq_pop),
      .count    (pq_count)
  );

  // FETCH OF THE VALUE
  reg f1_valid_reg;
  reg f2_valid_reg;
  reg [OW-1:0] f1_onu_reg;
  reg [OW-1:0] f2_onu_reg;
  reg f1_rng_reg;
  reg f2_rng_reg;
  reg f1_fwd_reg;
  reg f2_fwd_reg;
  reg [EW-1:0] f1_val_reg;
  reg [EW-1:0] f2_val_reg;

  reg [OW-1:0] buf_onu_reg[0:2*BUF_DEPTH-1];
  reg [EW-1:0] buf_val_reg[0:2*BUF_DEPTH-1];
  reg [3:0] buf_rd_reg;  // two bits per buffer
  reg [3:0] buf_wr_reg;
  reg [5:0] buf_count_reg;  // three bits per buffer

  // Buffer 0 takes ordinary updates, buffer 1 ranging results.
  wire [   2:0] nbuf_ahead = buf_count_reg[2:0] + (f1_valid_reg && !f1_rng_reg) +
      (f2_valid_reg && !f2_rng_reg);
  wire [   2:0] pbuf_ahead = buf_count_reg[5:3] + (f1_valid_reg && f1_rng_reg) +
      (f2_valid_reg && f2_rng_reg);
  assign pq_pop = pq_valid && (pbuf_ahead < BUF_DEPTH);
  assign q_pop  = q_valid && !pq_valid && (nbuf_ahead < BUF_DEPTH);
  wire fetch = (pq_pop || q_pop) && want[fetch_onu];

  assign fetch_onu   = pq_pop ? pq_onu : q_onu;
  assign fetch_drop  = (pq_pop || q_pop) && !want[fetch_onu];
  assign fetch_rng   = pq_pop;

  assign val_rd_en   = fetch;
  assign val_rd_addr = fetch_onu;

  // The value RAM is not read-through, so every write after the read is
  // carried along with the fetch.
  wire f1_hit = val_wr_en && (val_wr_onu == f1_onu_reg);
  wire f2_hit = val_wr_en && (val_wr_onu == f2_onu_reg);
  wire [EW-1:0] f2_value = f2_hit ? val_wr_data : (f2_fwd_reg ? f2_val_reg : val_rd_data);

  always @(posedge clk) begin
    if (rst) begin
      f1_valid_reg <= 1'b0;
      f2_valid_reg <= 1'b0;
    end else begin
      f1_valid_reg <= fetch;
      f2_valid_reg <= f1_valid_reg;
    end
    f1_onu_reg <= fetch_onu;
    f1_rng_reg <= pq_pop;
    f1_fwd_reg <= val_wr_en && (val_wr_onu == fetch_onu);
    f1_val_reg <= val_wr_data;
    f2_onu_reg <= f1_onu_reg;
    f2_rng_reg <= f1_rng_reg;
    f2_fwd_reg <= f1_hit || f1_fwd_reg;
    f2_val_reg <= f1_hit ? val_wr_data : f1_val_reg;
  end

  // OUTPUT BUFFERS
  wire [1:0] head_rd = head_sel ? buf_rd_reg[3:2] : buf_rd_reg[1:0];
  wire [2:0] head_slot = {head_sel, head_rd};
  wire       head_here = head_sel || (buf_count_reg[2:0] != 3'd0);
  wire       head_want = want[head_onu];
  wire       head_sendable = sendable[head_onu];

  assign head_sel   = buf_count_reg[5:3] != 3'd0;
  assign head_onu   = buf_onu_reg[head_slot];

  // A wanted head that may not be sent yet stays, and the entries behind it wait.
  assign send       = head_here && head_sendable && !map_open && eqd_ready;
  assign head_leave = send || (head_here && !head_want);
  wire [1:0] f2_wr = f2_rng_reg ? buf_wr_reg[3:2] : buf_wr_reg[1:0];

  wire [1:0] buf_in = {f2_valid_reg && f2_rng_reg, f2_valid_reg && !f2_rng_reg};
  wire [1:0] buf_out = {head_leave && head_sel, head_leave && !head_sel};

  always @(posedge clk) begin
    if (rst) begin
      buf_rd_reg    <= 4'd0;
      buf_wr_reg    <= 4'd0;
      buf_count_reg <= 6'd0;
    end else begin
      for (i = 0; i < 2; i = i + 1) begin
        if (buf_in[i]) buf_wr_reg[2*i+:2] <= buf_wr_reg[2*i+:2] + 1'b1;
        if (buf_out[i]) buf_rd_reg[2*i+:2] <= buf_rd_reg[2*i+:2] + 1'b1;
        if (buf_in[i] && !buf_out[i]) buf_count_reg[3*i+:3] <= buf_count_reg[3*i+:3] + 1'b1;
        else if (buf_out[i] && !buf_in[i]) buf_count_reg[3*i+:3] <= buf_count_reg[3*i+:3] - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < 2 * BUF_DEPTH; i = i + 1) begin
      if (val_wr_en && (buf_onu_reg[i] == val_wr_onu)) buf_val_reg[i] <= val_wr_data;
    end
    if (f2_valid_reg) begin
      buf_onu_reg[{f2_rng_reg, f2_wr}] <= f2_onu_reg;
      buf_val_reg[{f2_rng_reg, f2_wr}] <= f2_value;
    end
  end

  assign eqd_valid = head_here && head_sendable && !map_open;
  assign eqd_onu   = head_onu;
  assign eqd_value = buf_val_reg[head_slot];

endmodule
