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
  pk_order_chk #(
      .WIDTH(WIDTH),
      .CW   (CW)
  ) u_order (
      .clk        (clk),
      .rst        (rst),
      .take_first (take_first),
      .data_first (data_first),
      .take_second(take_second),
      .data_second(data_second),
      .pop        (pop),
      .out_valid  (out_valid),
      .out_data   (out_data),
      .count      (count)
  );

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
