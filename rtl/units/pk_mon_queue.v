// Small queue that takes up to two entries per cycle, the first one ahead.
module pk_mon_queue #(
    parameter DEPTH = 8,
    parameter WIDTH = 8
) (
    input  wire                       clk,
    input  wire                       rst,
    input  wire                       push_first,
    input  wire [          WIDTH-1:0] data_first,
    input  wire                       push_second,
    input  wire [          WIDTH-1:0] data_second,
    output wire                       room,
    output wire                       out_valid,
    output wire [          WIDTH-1:0] out_data,
    input  wire                       out_ready,
    output wire [$clog2(DEPTH+1)-1:0] count
);

  localparam integer PW = $clog2(DEPTH);
  localparam integer CW = $clog2(DEPTH + 1);
  localparam [CW-1:0] ROOM_LIMIT = DEPTH - 2;

  reg  [WIDTH-1:0] mem                                               [0:DEPTH-1];
  reg  [   PW-1:0] wr_reg;
  reg  [   PW-1:0] rd_reg;
  reg  [   CW-1:0] count_reg;

  // Both pushes need room for two, so a caller never sees one of a pair taken.
  wire             take_first = push_first & room;
  wire             take_second = push_second & room;
  wire             pop = out_valid & out_ready;
  wire [   PW-1:0] wr_second = take_first ? wr_reg + 1'b1 : wr_reg;
  wire [      1:0] pushed = {1'b0, take_first} + {1'b0, take_second};

  always @(posedge clk) begin
    if (rst) begin
      wr_reg    <= {PW{1'b0}};
      rd_reg    <= {PW{1'b0}};
      count_reg <= {CW{1'b0}};
    end else begin
      wr_reg    <= wr_reg + {{(PW - 2) {1'b0}}, pushed};
      rd_reg    <= rd_reg + {{(PW - 1) {1'b0}}, pop};
      count_reg <= count_reg + {{(CW - 2) {1'b0}}, pushed} - {{(CW - 1) {1'b0}}, pop};
    end
  end

  always @(posedge clk) begin
    if (take_first) mem[wr_reg] <= data_first;
    if (take_second) mem[wr_second] <= data_second;
  end

  assign room      = (count_reg <= ROOM_LIMIT);
  assign out_valid = (count_reg != {CW{1'b0}});
  assign out_data  = mem[rd_reg];
  assign count     = count_reg;

endmodule
