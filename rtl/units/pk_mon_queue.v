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
  localparam USE_RAM = (DEPTH == 64) && (WIDTH <= 46);  // two 32x46 register files

  reg  [PW-1:0] wr_reg;
  reg  [PW-1:0] rd_reg;
  reg  [CW-1:0] count_reg;

  // Both pushes need room for two, so a caller never sees one of a pair taken.
  wire          take_first = push_first & room;
  wire          take_second = push_second & room;
  wire          pop = out_valid & out_ready;
  wire [PW-1:0] wr_second = take_first ? wr_reg + 1'b1 : wr_reg;
  wire [   1:0] pushed = {1'b0, take_first} + {1'b0, take_second};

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

  assign room      = (count_reg <= ROOM_LIMIT);
  assign out_valid = (count_reg != {CW{1'b0}});
  assign count     = count_reg;

  generate
    if (!USE_RAM) begin : g_flop
      reg [WIDTH-1:0] mem[0:DEPTH-1];

      always @(posedge clk) begin
        if (take_first) mem[wr_reg] <= data_first;
        if (take_second) mem[wr_second] <= data_second;
      end

      assign out_data = mem[rd_reg];
    end else begin : g_ram
      // EVEN AND ODD BANKS
      // The two entries of a cycle are next to each other, so they always go
      // to different banks.
      wire first_odd = wr_reg[0];
      wire second_odd = wr_second[0];
      wire even_first = take_first & ~first_odd;
      wire odd_first = take_first & first_odd;
      wire even_wen = even_first | (take_second & ~second_odd);
      wire odd_wen = odd_first | (take_second & second_odd);
      wire [PW-2:0] even_waddr = even_first ? wr_reg[PW-1:1] : wr_second[PW-1:1];
      wire [PW-2:0] odd_waddr = odd_first ? wr_reg[PW-1:1] : wr_second[PW-1:1];
      wire [45:0] even_wdata = {{(46 - WIDTH) {1'b0}}, even_first ? data_first : data_second};
      wire [45:0] odd_wdata = {{(46 - WIDTH) {1'b0}}, odd_first ? data_first : data_second};

      // Both banks read the row of the next head in every cycle, so the head
      // is on the bank outputs one cycle later.
      wire [PW-1:0] rd_next = rd_reg + {{(PW - 1) {1'b0}}, pop};
      wire [45:0] even_rdata;
      wire [45:0] odd_rdata;

      pk_ram_tile_1r1w #(
          .KIND(2),
          .TAW (PW - 1),
          .TW  (46)
      ) u_even (
          .clk  (clk),
          .wen  (even_wen),
          .waddr(even_waddr),
          .wdata(even_wdata),
          .ren  (~rst),
          .raddr(rd_next[PW-1:1]),
          .rdata(even_rdata)
      );

      pk_ram_tile_1r1w #(
          .KIND(2),
          .TAW (PW - 1),
          .TW  (46)
      ) u_odd (
          .clk  (clk),
          .wen  (odd_wen),
          .waddr(odd_waddr),
          .wdata(odd_wdata),
          .ren  (~rst),
          .raddr(rd_next[PW-1:1]),
          .rdata(odd_rdata)
      );

      // HEAD BYPASS
      // A push into the next head is read in the cycle of its own write, which
      // the register file leaves undefined, so that entry is taken from a
      // register instead.
      wire first_is_head = take_first & (wr_reg == rd_next);
      wire second_is_head = take_second & (wr_second == rd_next);

      reg bypass_reg;
      reg [WIDTH-1:0] bypass_data_reg;

      always @(posedge clk) begin
        if (rst) bypass_reg <= 1'b0;
        else bypass_reg <= first_is_head | second_is_head;
      end

      always @(posedge clk) begin
        bypass_data_reg <= first_is_head ? data_first : data_second;
      end

      wire [45:0] bank_data = rd_reg[0] ? odd_rdata : even_rdata;

      assign out_data = bypass_reg ? bypass_data_reg : bank_data[WIDTH-1:0];

      wire unused_ok = ^bank_data[45:WIDTH];
    end
  endgenerate

endmodule
