module pk_stat_chk (
    input logic        clk,
    input logic        rst,
    input logic        stat_init_done,
    input logic        stat_req,
    input logic        stat_ack,
    input logic        stat_busy,
    input logic        ring_rd_en,
    input logic        ring_rd_gnt,
    input logic [ 1:0] ring_rd_slot,
    input logic [ 9:0] ring_rd_index,
    input logic        gnt_overflow,
    input logic        rcv_overflow,
    input logic        gnt_ready,
    input logic        rcv_ready
);

  // NOTHING LOST
  a_gnt_no_overflow :
  assert property (@(posedge clk) disable iff (rst) !gnt_overflow);

  a_rcv_no_overflow :
  assert property (@(posedge clk) disable iff (rst) !rcv_overflow);

  // Updates wait while a sweep runs.
  a_sweep_holds :
  assert property (@(posedge clk) disable iff (rst) stat_busy |-> !gnt_ready && !rcv_ready);

  // WINDOW HANDSHAKE
  a_ack_pulse :
  assert property (@(posedge clk) disable iff (rst) stat_ack |=> !stat_ack);

  a_ack_on_request :
  assert property (@(posedge clk) disable iff (rst) stat_ack |-> $past(stat_req));

  // RING PORT
  a_ring_hold :
  assert property (@(posedge clk) disable iff (rst) ring_rd_en && !ring_rd_gnt |=> ring_rd_en && $stable(
      ring_rd_slot
  ) && $stable(
      ring_rd_index
  ));

  // INIT
  a_init_stays :
  assert property (@(posedge clk) disable iff (rst) stat_init_done |=> stat_init_done);


  // COVERAGE
  c_stat_sweep :
  cover property (@(posedge clk) disable iff (rst) stat_init_done && stat_busy);

endmodule

bind pk_stat pk_stat_chk u_pk_stat_chk (
    .clk           (clk),
    .rst           (rst),
    .stat_init_done(stat_init_done),
    .stat_req      (stat_req),
    .stat_ack      (stat_ack),
    .stat_busy     (stat_busy),
    .ring_rd_en    (ring_rd_en),
    .ring_rd_gnt   (ring_rd_gnt),
    .ring_rd_slot  (ring_rd_slot),
    .ring_rd_index (ring_rd_index),
    .gnt_overflow  (gnt_overflow),
    .rcv_overflow  (rcv_overflow),
    .gnt_ready     (gnt_ready),
    .rcv_ready     (rcv_ready)
);
