module mon_queue_prop (
    input wire       clk,
    input wire       rst,
    input wire       push_first,
    input wire [3:0] data_first,
    input wire       push_second,
    input wire [3:0] data_second,
    input wire       out_ready,
    input wire       pick,
    input wire       pick_second
);
  localparam integer DEPTH = 8;
  localparam integer CW = 4;

  wire          room;
  wire          out_valid;
  wire [   3:0] out_data;
  wire [CW-1:0] count;

  pk_mon_queue #(
      .DEPTH(DEPTH),
      .WIDTH(4)
  ) dut (
      .clk        (clk),
      .rst        (rst),
      .push_first (push_first),
      .data_first (data_first),
      .push_second(push_second),
      .data_second(data_second),
      .room       (room),
      .out_valid  (out_valid),
      .out_data   (out_data),
      .out_ready  (out_ready),
      .count      (count)
  );

  // REFERENCE COUNT
  // A pair is taken whole while two words fit.
  reg  [CW-1:0] ref_count_reg;
  wire          ref_room = (ref_count_reg <= DEPTH - 2);
  wire          take_first = push_first && ref_room;
  wire          take_second = push_second && ref_room;
  wire          ref_pop = out_ready && (ref_count_reg != 0);

  always @(posedge clk) begin
    if (rst) ref_count_reg <= {CW{1'b0}};
    else ref_count_reg <= ref_count_reg + take_first + take_second - ref_pop;
  end

  // MARKED WORD
  // Bit 0 is set in one word, of either push, chosen freely. The first push
  // of a cycle goes ahead of the second.
  reg           track_reg;
  reg  [CW-1:0] ahead_reg;
  wire          mark_first = take_first && !track_reg && pick && !pick_second;
  wire          mark_second = take_second && !track_reg && pick && pick_second;

  always @(posedge clk) begin
    if (rst) begin
      track_reg <= 1'b0;
      ahead_reg <= {CW{1'b0}};
    end else if (mark_first || mark_second) begin
      track_reg <= 1'b1;
      ahead_reg <= ref_count_reg - ref_pop + (mark_second && take_first);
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
    assume (data_first[0] == mark_first);
    assume (data_second[0] == mark_second);
    if (started_reg && !rst) begin
      assert (count == ref_count_reg);
      assert (room == ref_room);
      assert (out_valid == (ref_count_reg != 0));
      if (track_reg) assert (ahead_reg < ref_count_reg);
      if (out_valid) assert (out_data[0] == (track_reg && (ahead_reg == 0)));
    end
  end
endmodule
