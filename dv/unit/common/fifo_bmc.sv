// Register file as its liberty describes it: read data one edge after ren_in,
// free after a non-read edge or a read of the word written on the same edge.
module fakeregfile_32x46 (
    input  wire        rclk,
    input  wire        ren_in,
    input  wire [ 4:0] raddr_in,
    output reg  [45:0] rdata_out,
    input  wire        wclk,
    input  wire        wen_in,
    input  wire [ 4:0] waddr_in,
    input  wire [45:0] wdata_in,
    input  wire [45:0] wmask_in
);
  reg [45:0] mem_reg[0:31];
  wire [45:0] free_data = $anyseq;

  always @(posedge wclk) begin
    if (wen_in) mem_reg[waddr_in] <= (wdata_in & wmask_in) | (mem_reg[waddr_in] & ~wmask_in);
  end

  always @(posedge rclk) begin
    if (ren_in && !(wen_in && (waddr_in == raddr_in))) rdata_out <= mem_reg[raddr_in];
    else rdata_out <= free_data;
  end
endmodule

// pk_fifo in its RAM form (32 x 17) against the FIFO rules under free stimulus
// and resets: count, in_ready and out_valid as a plain FIFO gives them, and
// every word popped in push order with its data.
module fifo_bmc (
    input wire        clk,
    input wire        rst,
    input wire        in_valid,
    input wire [16:0] in_data,
    input wire        out_ready
);
  localparam integer DEPTH = 32;
  localparam integer WIDTH = 17;

  wire             in_ready;
  wire             out_valid;
  wire [WIDTH-1:0] out_data;
  wire [      5:0] count;

  pk_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .clk      (clk),
      .rst      (rst),
      .in_valid (in_valid),
      .in_data  (in_data),
      .in_ready (in_ready),
      .out_valid(out_valid),
      .out_data (out_data),
      .out_ready(out_ready),
      .count    (count)
  );

  // REFERENCE COUNT
  reg [5:0] ref_count_reg;
  wire ref_push = in_valid && (ref_count_reg != DEPTH);
  wire ref_pop = out_ready && (ref_count_reg != 0);

  always @(posedge clk) begin
    if (rst) ref_count_reg <= 6'd0;
    else ref_count_reg <= ref_count_reg + {5'd0, ref_push} - {5'd0, ref_pop};
  end

  // TRACKED WORD
  // One push, chosen freely, is followed to its pop, so order and data hold
  // for every word without a copy of the array.
  wire [7:0] pick = $anyconst;
  reg  [7:0] push_index_reg;
  reg  [7:0] pop_index_reg;
  reg  [1:0] track_reg;  // 0 before the pick is pushed, 1 held, 2 popped
  reg  [WIDTH-1:0] track_data_reg;
  reg              track_ram_reg;  // pushed behind 4 words, so through the RAM

  always @(posedge clk) begin
    if (rst) begin
      push_index_reg <= 8'd0;
      pop_index_reg  <= 8'd0;
      track_reg      <= 2'd0;
    end else begin
      if (ref_push) push_index_reg <= push_index_reg + 8'd1;
      if (ref_pop) pop_index_reg <= pop_index_reg + 8'd1;
      if (ref_push && (track_reg == 2'd0) && (push_index_reg == pick)) begin
        track_reg      <= 2'd1;
        track_data_reg <= in_data;
        track_ram_reg  <= (ref_count_reg >= 6'd4);
      end
      if (ref_pop && (track_reg == 2'd1) && (pop_index_reg == pick)) track_reg <= 2'd2;
    end
  end

  // PROPERTIES
  reg started_reg = 1'b0;

  always @(posedge clk) started_reg <= 1'b1;

  always @(*) begin
    if (!started_reg) assume (rst);
    if (started_reg && !rst) begin
      assert (count == ref_count_reg);
      assert (in_ready == (ref_count_reg != DEPTH));
      assert (out_valid == (ref_count_reg != 0));
`ifndef CONTROL_ONLY
      if (out_valid && (track_reg == 2'd1) && (pop_index_reg == pick))
        assert (out_data == track_data_reg);
`endif
      cover ((track_reg == 2'd2) && track_ram_reg);
    end
  end
endmodule
