module pk_mon_queue_chk #(
    parameter DEPTH = 8,
    parameter WIDTH = 8,
    parameter CW    = 4
) (
    input logic             clk,
    input logic             rst,
    input logic             push_first,
    input logic [WIDTH-1:0] data_first,
    input logic             push_second,
    input logic [WIDTH-1:0] data_second,
    input logic             room,
    input logic             out_valid,
    input logic [WIDTH-1:0] out_data,
    input logic             out_ready,
    input logic [   CW-1:0] count
);

  wire take_first = push_first && room;
  wire take_second = push_second && room;
  wire pop = out_valid && out_ready;

  // COUNT
  a_room :
  assert property (@(posedge clk) disable iff (rst) room == (32'(count) + 2 <= DEPTH));
  a_valid :
  assert property (@(posedge clk) disable iff (rst) out_valid == (count != '0));
  a_count_step :
  assert property (@(posedge clk) disable iff (rst) !$past(
      rst
  ) |-> count == CW'($past(
      count
  ) + $past(
      take_first
  ) + $past(
      take_second
  ) - $past(
      pop
  )));

  // ORDER
  // The next word taken while none is followed, the first push ahead of the
  // second, must leave when the words ahead of it have left.
  logic             track_reg;
  logic [   CW-1:0] ahead_reg;
  logic [WIDTH-1:0] track_data_reg;

  always_ff @(posedge clk) begin
    if (rst) begin
      track_reg <= 1'b0;
    end else if (!track_reg && take_first) begin
      track_reg      <= 1'b1;
      ahead_reg      <= count - CW'(pop);
      track_data_reg <= data_first;
    end else if (!track_reg && take_second) begin
      track_reg      <= 1'b1;
      ahead_reg      <= count - CW'(pop);
      track_data_reg <= data_second;
    end else if (track_reg && pop) begin
      if (ahead_reg == '0) track_reg <= 1'b0;
      else ahead_reg <= ahead_reg - 1'b1;
    end
  end

  a_track_inside :
  assert property (@(posedge clk) disable iff (rst) track_reg |-> ahead_reg < count);
  a_order :
  assert property (@(posedge clk) disable iff (rst) track_reg && (ahead_reg == '0) |->
      out_valid && (out_data == track_data_reg));

endmodule

bind pk_mon_queue pk_mon_queue_chk #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH),
    .CW   (CW)
) u_pk_mon_queue_chk (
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
