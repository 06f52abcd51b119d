// Read-modify-write pipeline over pk_ram_1r1w with the modify step left to the client.
module pk_rmw #(
    parameter DEPTH = 1024,
    parameter WIDTH = 64,
    parameter OP_W  = 8
) (
    input  wire                                         clk,
    input  wire                                         rst,
    input  wire                                         op_valid,
    input  wire [((DEPTH > 1) ? $clog2(DEPTH) : 1)-1:0] op_addr,
    input  wire                                         op_write,
    input  wire [                             OP_W-1:0] op_info,
    input  wire                                         ext_rd_en,
    input  wire [((DEPTH > 1) ? $clog2(DEPTH) : 1)-1:0] ext_rd_addr,
    output wire [                            WIDTH-1:0] rd_data,
    input  wire                                         ext_wr_en,
    input  wire [((DEPTH > 1) ? $clog2(DEPTH) : 1)-1:0] ext_wr_addr,
    input  wire [                            WIDTH-1:0] ext_wr_data,
    output wire                                         early_valid,
    output wire [                             OP_W-1:0] early_info,
    output wire [                            WIDTH-1:0] early_data,
    output wire                                         mod_valid,
    output wire [((DEPTH > 1) ? $clog2(DEPTH) : 1)-1:0] mod_addr,
    output wire                                         mod_write,
    output wire [                             OP_W-1:0] mod_info,
    output wire [                            WIDTH-1:0] mod_data,
    input  wire [                            WIDTH-1:0] mod_result,
    output wire                                         res_valid,
    output wire [((DEPTH > 1) ? $clog2(DEPTH) : 1)-1:0] res_addr,
    output wire                                         res_write,
    output wire [                             OP_W-1:0] res_info,
    output wire [                            WIDTH-1:0] res_data
);

  localparam AW = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  // RAM PORTS
  reg              s3_valid_reg;
  reg              s3_write_reg;
  reg  [   AW-1:0] s3_addr_reg;
  reg              s4_valid_reg;
  reg              s4_write_reg;
  reg  [   AW-1:0] s4_addr_reg;
  reg  [ OP_W-1:0] s4_info_reg;
  reg  [WIDTH-1:0] s4_data_reg;

  wire             s4_wr = s4_valid_reg && s4_write_reg;
  wire             wr_en = ext_wr_en || s4_wr;
  wire [   AW-1:0] wr_addr = ext_wr_en ? ext_wr_addr : s4_addr_reg;
  wire [WIDTH-1:0] wr_data = ext_wr_en ? ext_wr_data : s4_data_reg;

  wire             rd_en = ext_rd_en || op_valid;
  wire [   AW-1:0] rd_addr = ext_rd_en ? ext_rd_addr : op_addr;

  pk_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  // LAST TWO WRITES
  reg             w1_en_reg;
  reg [   AW-1:0] w1_addr_reg;
  reg [WIDTH-1:0] w1_data_reg;
  reg [WIDTH-1:0] w2_data_reg;

  always @(posedge clk) begin
    if (rst) w1_en_reg <= 1'b0;
    else w1_en_reg <= wr_en;
    w1_addr_reg <= wr_addr;
    w1_data_reg <= wr_data;
    w2_data_reg <= w1_data_reg;
  end

  // STAGE 1
  reg            s1_valid_reg;
  reg            s1_write_reg;
  reg [  AW-1:0] s1_addr_reg;
  reg [OP_W-1:0] s1_info_reg;

  always @(posedge clk) begin
    if (rst) s1_valid_reg <= 1'b0;
    else s1_valid_reg <= op_valid;
    s1_write_reg <= op_write;
    s1_addr_reg  <= op_addr;
    s1_info_reg  <= op_info;
  end

  // STAGE 2
  reg             s2_valid_reg;
  reg             s2_write_reg;
  reg  [  AW-1:0] s2_addr_reg;
  reg  [OP_W-1:0] s2_info_reg;
  reg             s2_fwd_s3_reg;
  reg             s2_fwd_s4_reg;
  reg             s2_fwd_w1_reg;
  reg             s2_fwd_w2_reg;

  wire            s2_wr = s2_valid_reg && s2_write_reg;
  wire            s3_wr = s3_valid_reg && s3_write_reg;

  // Every write the stage-2 read missed, decided a cycle ahead
  always @(posedge clk) begin
    if (rst) s2_valid_reg <= 1'b0;
    else s2_valid_reg <= s1_valid_reg;
    s2_write_reg  <= s1_write_reg;
    s2_addr_reg   <= s1_addr_reg;
    s2_info_reg   <= s1_info_reg;
    s2_fwd_s3_reg <= s2_wr && (s2_addr_reg == s1_addr_reg);
    s2_fwd_s4_reg <= s3_wr && (s3_addr_reg == s1_addr_reg);
    s2_fwd_w1_reg <= wr_en && (wr_addr == s1_addr_reg);
    s2_fwd_w2_reg <= w1_en_reg && (w1_addr_reg == s1_addr_reg);
  end

  // The op in stage 3 is still being modified, so stage 2 takes its entry as
  // read and stage 3 swaps in the modified copy one cycle later.
  reg [WIDTH-1:0] s2_entry;
  reg [WIDTH-1:0] s3_base_reg;

  always @(*) begin
    if (s2_fwd_s3_reg) s2_entry = s3_base_reg;
    else if (s2_fwd_s4_reg) s2_entry = s4_data_reg;
    else if (s2_fwd_w1_reg) s2_entry = w1_data_reg;
    else if (s2_fwd_w2_reg) s2_entry = w2_data_reg;
    else s2_entry = rd_data;
  end

  assign early_valid = s2_valid_reg;
  assign early_info  = s2_info_reg;
  assign early_data  = s2_entry;

  // STAGE 3
  reg            s3_late_reg;
  reg [OP_W-1:0] s3_info_reg;

  always @(posedge clk) begin
    if (rst) s3_valid_reg <= 1'b0;
    else s3_valid_reg <= s2_valid_reg;
    s3_write_reg <= s2_write_reg;
    s3_late_reg  <= s2_fwd_s3_reg;
    s3_addr_reg  <= s2_addr_reg;
    s3_info_reg  <= s2_info_reg;
    s3_base_reg  <= s2_entry;
  end

  assign mod_valid = s3_valid_reg;
  assign mod_addr  = s3_addr_reg;
  assign mod_write = s3_write_reg;
  assign mod_info  = s3_info_reg;
  assign mod_data  = s3_late_reg ? s4_data_reg : s3_base_reg;

  // STAGE 4
  always @(posedge clk) begin
    if (rst) s4_valid_reg <= 1'b0;
    else s4_valid_reg <= s3_valid_reg;
    s4_write_reg <= s3_write_reg;
    s4_addr_reg  <= s3_addr_reg;
    s4_info_reg  <= s3_info_reg;
    s4_data_reg  <= mod_result;
  end

  assign res_valid = s4_valid_reg;
  assign res_addr  = s4_addr_reg;
  assign res_write = s4_write_reg;
  assign res_info  = s4_info_reg;
  assign res_data  = s4_data_reg;

endmodule
