module fifo_prop #(
    parameter DEPTH = 4,
    parameter WIDTH = 4
) (
    input wire             clk,
    input wire             rst,
    input wire             in_valid,
    input wire [WIDTH-1:0] in_data,
    input wire             out_ready,
    input wire             pick
);
  localparam integer CW = $clog2(DEPTH + 1);

  wire             in_ready;
  wire             out_valid;
  wire [WIDTH-1:0] out_data;
  wire [   CW-1:0] count;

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
  reg  [CW-1:0] ref_count_reg;
  wire          ref_push = in_valid && (ref_count_reg != DEPTH);
  wire          ref_pop = out_ready && (ref_count_reg != 0);

  always @(posedge clk) begin
    if (rst) ref_count_reg <= {CW{1'b0}};
    else ref_count_reg <= ref_count_reg + ref_push - ref_pop;
  end

  // MARKED WORD
  // Bit 0 of every word is low except in one push, chosen freely. The word
  // must leave exactly when the words ahead of it have left, and no other
  // word at the head may carry the mark. The other bits take no part, and
  // every bit goes through the same logic.
  reg           track_reg;
  reg  [CW-1:0] ahead_reg;
  wire          mark = ref_push && !track_reg && pick;

  always @(posedge clk) begin
    if (rst) begin
      track_reg <= 1'b0;
      ahead_reg <= {CW{1'b0}};
    end else if (mark) begin
      track_reg <= 1'b1;
      ahead_reg <= ref_count_reg - ref_pop;
    end else if (track_reg && ref_pop) begin
      if (ahead_reg == 0) track_reg <= 1'b0;
      else ahead_reg <= ahead_reg - 1'b1;
    end
  end

  // PROPERTIES
  reg started_reg = 1'b0;

  always @(posedge clk) started_reg <= 1'b1;

  always @(*) begin
    if (!started_reg) assume (rst);
    assume (in_data[0] == mark);
    if (started_reg && !rst) begin
      assert (count == ref_count_reg);
      assert (in_ready == (ref_count_reg != DEPTH));
      assert (out_valid == (ref_count_reg != 0));
      if (track_reg) assert (ahead_reg < ref_count_reg);
      if (out_valid) assert (out_data[0] == (track_reg && (ahead_reg == 0)));
    end
  end
endmodule
