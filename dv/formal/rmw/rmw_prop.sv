module rmw_prop (
    input wire       clk,
    input wire       rst,
    input wire       op_valid,
    input wire [1:0] op_addr,
    input wire       op_write,
    input wire       ext_rd_en,
    input wire [1:0] ext_rd_addr,
    input wire       ext_wr_en,
    input wire [1:0] ext_wr_addr,
    input wire [3:0] ext_wr_data,
    input wire [3:0] mod_result
);
  wire [3:0] rd_data;
  wire       early_valid;
  wire       early_info;
  wire [3:0] early_data;
  wire       mod_valid;
  wire [1:0] mod_addr;
  wire       mod_write;
  wire       mod_info;
  wire [3:0] mod_data;
  wire       res_valid;
  wire [1:0] res_addr;
  wire       res_write;
  wire       res_info;
  wire [3:0] res_data;

  pk_rmw #(
      .DEPTH(4),
      .WIDTH(4),
      .OP_W (1)
  ) dut (
      .clk        (clk),
      .rst        (rst),
      .op_valid   (op_valid),
      .op_addr    (op_addr),
      .op_write   (op_write),
      .op_info    (1'b0),
      .ext_rd_en  (ext_rd_en),
      .ext_rd_addr(ext_rd_addr),
      .rd_data    (rd_data),
      .ext_wr_en  (ext_wr_en),
      .ext_wr_addr(ext_wr_addr),
      .ext_wr_data(ext_wr_data),
      .early_valid(early_valid),
      .early_info (early_info),
      .early_data (early_data),
      .mod_valid  (mod_valid),
      .mod_addr   (mod_addr),
      .mod_write  (mod_write),
      .mod_info   (mod_info),
      .mod_data   (mod_data),
      .mod_result (mod_result),
      .res_valid  (res_valid),
      .res_addr   (res_addr),
      .res_write  (res_write),
      .res_info   (res_info),
      .res_data   (res_data)
  );

  // WATCHED ENTRY
  // One address, fixed at the start, and the last value written to it by
  // either writer.
  wire [1:0] watch_reg = $anyconst;
  reg        shadow_set_reg;
  reg  [3:0] shadow_reg;
  reg        ext_hit_reg;
  wire       res_wr = res_valid && res_write;
  wire       wr_en = ext_wr_en || res_wr;
  wire [1:0] wr_addr = ext_wr_en ? ext_wr_addr : res_addr;
  wire [3:0] wr_data = ext_wr_en ? ext_wr_data : res_data;

  always @(posedge clk) begin
    if (rst) shadow_set_reg <= 1'b0;
    else if (wr_en && (wr_addr == watch_reg)) shadow_set_reg <= 1'b1;
    if (wr_en && (wr_addr == watch_reg)) shadow_reg <= wr_data;
    ext_hit_reg <= !rst && ext_wr_en && (ext_wr_addr == watch_reg);
  end

  // An external write to the entry in its modify cycle or the one before is
  // not forwarded, as the port rules of the pipeline state.
  wire ext_near = (ext_wr_en && (ext_wr_addr == watch_reg)) || ext_hit_reg;
  wire [3:0] expect_data = (res_wr && (res_addr == watch_reg)) ? res_data : shadow_reg;

  // PROPERTIES
  reg started_reg = 1'b0;

  always @(posedge clk) started_reg <= 1'b1;

  always @(*) begin
    if (!started_reg) assume (rst);
    assume (!(op_valid && ext_rd_en));
    assume (!(ext_wr_en && res_wr));
    if (started_reg && !rst) begin
      if (mod_valid && (mod_addr == watch_reg) && shadow_set_reg && !ext_near)
        assert (mod_data == expect_data);
    end
  end
endmodule
