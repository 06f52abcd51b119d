// Sweep order of one DBA pass: ONU table prefetch and one allocation slot per cycle.
`include "pk_defs.vh"

module pk_dba_sweep (
    input  wire                   clk,
    input  wire                   rst,
    input  wire                   start,
    input  wire [  `PK_ONU_W-1:0] rot,
    input  wire [`PK_NUM_ONU-1:0] grant_en,
    input  wire [       4*10-1:0] ovh_table,
    output wire                   onu_rd_en,
    output wire [  `PK_ONU_W-1:0] onu_rd_addr,
    input  wire                   onu_rd_valid,
    input  wire [           63:0] onu_rd_data,
    output wire                   slot_valid,
    output wire                   slot_end,
    output wire                   slot_head,
    output wire [`PK_ALLOC_W-1:0] slot_alloc,
    output wire [  `PK_ONU_W-1:0] slot_onu,
    output wire [ `PK_PROF_W-1:0] slot_prof,
    output wire [            9:0] slot_ovh,
    output wire                   done
);

  localparam integer DESC_W = `PK_ONU_W + `PK_ALLOC_W + `PK_ACOUNT_W + `PK_PROF_W;
  localparam integer FIFO_DEPTH = 16;
  localparam integer COUNT_W = 5;

  // OUTPUT REGISTERS
  reg onu_rd_en_reg;
  reg [`PK_ONU_W-1:0] onu_rd_addr_reg;
  reg slot_valid_reg;
  reg slot_end_reg;
  reg slot_head_reg;
  reg [`PK_ALLOC_W-1:0] slot_alloc_reg;
  reg [`PK_ONU_W-1:0] slot_onu_reg;
  reg [`PK_PROF_W-1:0] slot_prof_reg;
  reg [9:0] slot_ovh_reg;

  assign onu_rd_en   = onu_rd_en_reg;
  assign onu_rd_addr = onu_rd_addr_reg;
  assign slot_valid  = slot_valid_reg;
  assign slot_end    = slot_end_reg;
  assign slot_head   = slot_head_reg;
  assign slot_alloc  = slot_alloc_reg;
  assign slot_onu    = slot_onu_reg;
  assign slot_prof   = slot_prof_reg;
  assign slot_ovh    = slot_ovh_reg;

  // ONU FETCH
  reg [8:0] fetch_count_reg;
  reg [2:0] tag_valid_reg;
  reg [`PK_ONU_W-1:0] tag_onu_reg[0:2];

  wire [`PK_ONU_W-1:0] fetch_onu = rot + fetch_count_reg[`PK_ONU_W-1:0];
  wire fetch_busy = !fetch_count_reg[8];

  wire [COUNT_W-1:0] fifo_count;
  wire [2:0]         in_flight = {2'b00, onu_rd_en_reg} + {2'b00, tag_valid_reg[0]} +
                                 {2'b00, tag_valid_reg[1]} + {2'b00, tag_valid_reg[2]};
  wire [COUNT_W:0] fetch_used = {1'b0, fifo_count} + {{(COUNT_W - 2) {1'b0}}, in_flight};
  wire fetch_room = fetch_used < FIFO_DEPTH[COUNT_W:0];
  wire fetch_step = fetch_busy && fetch_room;

  always @(posedge clk) begin
    if (rst) begin
      fetch_count_reg <= 9'h100;
      onu_rd_en_reg   <= 1'b0;
      tag_valid_reg   <= 3'b000;
    end else begin
      if (start) begin
        fetch_count_reg <= 9'd0;
      end else if (fetch_step) begin
        fetch_count_reg <= fetch_count_reg + 9'd1;
      end
      onu_rd_en_reg <= fetch_step && !start && grant_en[fetch_onu];
      tag_valid_reg <= {tag_valid_reg[1:0], onu_rd_en_reg};
    end
  end

  always @(posedge clk) begin
    onu_rd_addr_reg <= fetch_onu;
    tag_onu_reg[0]  <= onu_rd_addr_reg;
    tag_onu_reg[1]  <= tag_onu_reg[0];
    tag_onu_reg[2]  <= tag_onu_reg[1];
  end

  // DESCRIPTOR QUEUE
  wire desc_push = tag_valid_reg[2] && onu_rd_valid;
  wire [DESC_W-1:0] desc_in = {
    tag_onu_reg[2],
    onu_rd_data[`PK_ONU_FIRST],
    onu_rd_data[`PK_ONU_COUNT],
    onu_rd_data[`PK_ONU_PROF]
  };
  wire desc_valid;
  wire [DESC_W-1:0] desc_out;
  wire desc_pop;
  wire unused_desc_ready;

  pk_fifo #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH(DESC_W)
  ) u_desc_fifo (
      .clk(clk),
      .rst(rst),
      .in_valid(desc_push),
      .in_data(desc_in),
      .in_ready(unused_desc_ready),
      .out_valid(desc_valid),
      .out_data(desc_out),
      .out_ready(desc_pop),
      .count(fifo_count)
  );

  // ALLOCATION ISSUE
  reg                     have_onu_reg;
  reg  [   `PK_ONU_W-1:0] cur_onu_reg;
  reg  [ `PK_ALLOC_W-1:0] cur_first_reg;
  reg  [`PK_ACOUNT_W-1:0] cur_count_reg;
  reg  [  `PK_PROF_W-1:0] cur_prof_reg;
  reg  [`PK_ACOUNT_W-1:0] index_reg;

  wire                    onu_has_more = index_reg != cur_count_reg;
  wire                    emit_alloc = have_onu_reg && onu_has_more;
  wire                    emit_end = have_onu_reg && !onu_has_more;
  assign desc_pop = desc_valid && (!have_onu_reg || emit_end);

  always @(posedge clk) begin
    if (rst) begin
      have_onu_reg   <= 1'b0;
      index_reg      <= {`PK_ACOUNT_W{1'b0}};
      slot_valid_reg <= 1'b0;
      slot_end_reg   <= 1'b0;
      slot_head_reg  <= 1'b0;
    end else begin
      slot_valid_reg <= emit_alloc || emit_end;
      slot_end_reg   <= emit_end;
      slot_head_reg  <= index_reg == {`PK_ACOUNT_W{1'b0}};
      if (desc_pop) begin
        have_onu_reg <= 1'b1;
        index_reg    <= {`PK_ACOUNT_W{1'b0}};
      end else if (emit_end) begin
        have_onu_reg <= 1'b0;
      end else if (emit_alloc) begin
        index_reg <= index_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (desc_pop) begin
      {cur_onu_reg, cur_first_reg, cur_count_reg, cur_prof_reg} <= desc_out;
    end
    slot_alloc_reg <= cur_first_reg + {{(`PK_ALLOC_W - `PK_ACOUNT_W) {1'b0}}, index_reg};
    slot_onu_reg   <= cur_onu_reg;
    slot_prof_reg  <= cur_prof_reg;
    slot_ovh_reg   <= ovh_table[cur_prof_reg*10+:10];
  end

  wire unused_onu_bits = &{1'b0, onu_rd_data[63:61], onu_rd_data[55:50], onu_rd_data[39:38],
                           onu_rd_data[35:0]};

  assign done = !fetch_busy && !onu_rd_en_reg && (tag_valid_reg == 3'b000) &&
                (fifo_count == {COUNT_W{1'b0}}) && !have_onu_reg;

endmodule
