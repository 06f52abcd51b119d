// Granted words: grant records of the map stream, released when their map is delivered.
`include "pk_defs.vh"

module pk_stat_gnt (
    input  wire                    clk,
    input  wire                    rst,
    input  wire                    map_valid,
    input  wire                    map_ready,
    /* verilator lint_off UNUSEDSIGNAL */  // only type, abort, allocation and length are read
    input  wire [`PK_STREAM_W-1:0] map_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                    upd_valid,
    output wire [ `PK_ALLOC_W-1:0] upd_alloc,
    output wire [ `PK_GRANT_W-1:0] upd_words,
    input  wire                    upd_ready,
    output wire                    overflow
);

  localparam REC_DEPTH = 1024;  // two maps of 512 grants
  localparam REC_W = `PK_ALLOC_W + `PK_GRANT_W;
  localparam MAP_DEPTH = 4;
  localparam COUNT_W = 11;
  localparam MAP_W = COUNT_W + 1;

  localparam [3:0] T_GRANT = 4'd2;
  localparam [3:0] T_PINNED = 4'd4;
  localparam [3:0] T_TRAILER = 4'd15;

  // SNOOP
  wire [3:0] beat_type = map_data[63:60];
  wire beat = map_valid && map_ready;
  wire beat_grant = beat && ((beat_type == T_GRANT) || (beat_type == T_PINNED));
  wire beat_trailer = beat && (beat_type == T_TRAILER);
  wire beat_abort = map_data[59];

  reg [COUNT_W-1:0] map_count_reg;

  always @(posedge clk) begin
    if (rst) map_count_reg <= {COUNT_W{1'b0}};
    else if (beat_trailer) map_count_reg <= {COUNT_W{1'b0}};
    else if (beat_grant) map_count_reg <= map_count_reg + 1'b1;
  end

  // RECORD AND MAP QUEUES
  wire rec_in_ready;
  wire rec_out_valid;
  wire [REC_W-1:0] rec_out_data;
  wire rec_pop;
  wire map_in_ready;
  wire map_out_valid;
  wire [MAP_W-1:0] map_out_data;
  wire map_pop;

  /* verilator lint_off PINCONNECTEMPTY */
  pk_fifo #(
      .DEPTH(REC_DEPTH),
      .WIDTH(REC_W)
  ) u_records (
      .clk      (clk),
      .rst      (rst),
      .in_valid (beat_grant),
      .in_data  ({map_data[49:40], map_data[16:0]}),
      .in_ready (rec_in_ready),
      .out_valid(rec_out_valid),
      .out_data (rec_out_data),
      .out_ready(rec_pop),
      .count    ()
  );

  pk_fifo #(
      .DEPTH(MAP_DEPTH),
      .WIDTH(MAP_W)
  ) u_maps (
      .clk      (clk),
      .rst      (rst),
      .in_valid (beat_trailer),
      .in_data  ({beat_abort, map_count_reg}),
      .in_ready (map_in_ready),
      .out_valid(map_out_valid),
      .out_data (map_out_data),
      .out_ready(map_pop),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // RELEASE
  // A closed map's records are passed on when it was delivered and dropped when it was aborted.
  reg [COUNT_W-1:0] left_reg;
  reg keep_reg;

  assign map_pop = map_out_valid && (left_reg == {COUNT_W{1'b0}});
  wire pass = (left_reg != {COUNT_W{1'b0}}) && rec_out_valid;
  assign rec_pop = pass && (!keep_reg || upd_ready);

  always @(posedge clk) begin
    if (rst) begin
      left_reg <= {COUNT_W{1'b0}};
      keep_reg <= 1'b0;
    end else if (map_pop) begin
      left_reg <= map_out_data[COUNT_W-1:0];
      keep_reg <= !map_out_data[COUNT_W];
    end else if (rec_pop) begin
      left_reg <= left_reg - 1'b1;
    end
  end

  assign upd_valid = pass && keep_reg;
  assign upd_alloc = rec_out_data[REC_W-1:`PK_GRANT_W];
  assign upd_words = rec_out_data[`PK_GRANT_W-1:0];
  assign overflow  = (beat_grant && !rec_in_ready) || (beat_trailer && !map_in_ready);

endmodule
