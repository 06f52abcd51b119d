// Received words: the grant records of each received burst, read back from the frame ring.
`include "pk_defs.vh"

module pk_stat_rx (
    input  wire                     clk,
    input  wire                     rst,
    input  wire                     rx_valid,
    input  wire [              1:0] rx_slot,
    input  wire [`PK_REC_CNT_W-1:0] rx_first,
    input  wire [ `PK_ACOUNT_W-1:0] rx_count,
    output wire                     ring_rd_en,
    output wire [              1:0] ring_rd_slot,
    output wire [`PK_REC_CNT_W-1:0] ring_rd_index,
    input  wire                     ring_rd_gnt,
    /* verilator lint_off UNUSEDSIGNAL */  // ONU, profile and start word are not needed
    input  wire [ `PK_STREAM_W-1:0] ring_rd_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                     upd_valid,
    output wire [  `PK_ALLOC_W-1:0] upd_alloc,
    output wire [  `PK_GRANT_W-1:0] upd_words,
    input  wire                     upd_ready,
    output wire                     overflow
);

  localparam EV_DEPTH = 512;  // one frame of single-grant bursts
  localparam EV_W = 2 + `PK_REC_CNT_W + `PK_ACOUNT_W;
  localparam REC_DEPTH = 8;
  localparam REC_W = `PK_ALLOC_W + `PK_GRANT_W;
  localparam REC_CW = $clog2(REC_DEPTH + 1);

  localparam [3:0] T_GRANT = 4'd2;
  localparam [3:0] T_PINNED = 4'd4;

  // BURST EVENTS
  wire ev_in_ready;
  wire ev_out_valid;
  wire [EV_W-1:0] ev_out_data;
  wire ev_pop;

  /* verilator lint_off PINCONNECTEMPTY */
  pk_fifo #(
      .DEPTH(EV_DEPTH),
      .WIDTH(EV_W)
  ) u_events (
      .clk      (clk),
      .rst      (rst),
      .in_valid (rx_valid),
      .in_data  ({rx_slot, rx_first, rx_count}),
      .in_ready (ev_in_ready),
      .out_valid(ev_out_valid),
      .out_data (ev_out_data),
      .out_ready(ev_pop),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  wire [1:0] ev_slot = ev_out_data[EV_W-1-:2];
  wire [`PK_REC_CNT_W-1:0] ev_first = ev_out_data[`PK_ACOUNT_W+:`PK_REC_CNT_W];
  wire [`PK_ACOUNT_W-1:0] ev_count = ev_out_data[`PK_ACOUNT_W-1:0];

  // RING READS
  // A read is requested only while the record queue has room for it and for every read still in
  // flight, so returning data always finds a place.
  reg [`PK_ACOUNT_W-1:0] step_reg;
  reg [1:0] flight_reg;
  reg [1:0] data_pipe_reg;
  wire [REC_CW-1:0] rec_count;

  wire room = ({1'b0, rec_count} + {{(REC_CW - 1) {1'b0}}, flight_reg}) < REC_DEPTH;
  wire more = ev_out_valid && (step_reg != ev_count);
  wire issue = ring_rd_en && ring_rd_gnt;
  wire last = issue && (step_reg == ev_count - 1'b1);
  wire empty_event = ev_out_valid && (ev_count == {`PK_ACOUNT_W{1'b0}});
  wire data_valid = data_pipe_reg[1];
  wire data_grant = (ring_rd_data[63:60] == T_GRANT) || (ring_rd_data[63:60] == T_PINNED);

  reg rd_en_reg;

  // Once raised, the request stays up until granted, because room can only grow meanwhile.
  assign ring_rd_en    = rd_en_reg || (more && room);
  assign ring_rd_slot  = ev_slot;
  assign ring_rd_index = ev_first + {{(`PK_REC_CNT_W - `PK_ACOUNT_W) {1'b0}}, step_reg};
  assign ev_pop        = last || empty_event;

  always @(posedge clk) begin
    if (rst) begin
      step_reg      <= {`PK_ACOUNT_W{1'b0}};
      flight_reg    <= 2'd0;
      data_pipe_reg <= 2'd0;
      rd_en_reg     <= 1'b0;
    end else begin
      rd_en_reg     <= ring_rd_en && !ring_rd_gnt;
      data_pipe_reg <= {data_pipe_reg[0], issue};
      flight_reg    <= flight_reg + {1'b0, issue} - {1'b0, data_valid};
      if (last) step_reg <= {`PK_ACOUNT_W{1'b0}};
      else if (issue) step_reg <= step_reg + 1'b1;
    end
  end

  // RECORDS
  wire rec_in_ready;

  pk_fifo #(
      .DEPTH(REC_DEPTH),
      .WIDTH(REC_W)
  ) u_records (
      .clk      (clk),
      .rst      (rst),
      .in_valid (data_valid && data_grant),
      .in_data  ({ring_rd_data[49:40], ring_rd_data[16:0]}),
      .in_ready (rec_in_ready),
      .out_valid(upd_valid),
      .out_data ({upd_alloc, upd_words}),
      .out_ready(upd_ready),
      .count    (rec_count)
  );

  assign overflow = (rx_valid && !ev_in_ready) || (data_valid && data_grant && !rec_in_ready);

endmodule
