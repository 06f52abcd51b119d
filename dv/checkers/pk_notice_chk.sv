// Assertions on the notice port, the store pipeline and the pinned grant list of pk_notice.
`include "pk_defs.vh"
module pk_notice_chk (
    input logic        clk,
    input logic        rst,
    input logic        sys_ready,
    input logic        init_done,
    input logic        s_ntc_tvalid,
    input logic        s_ntc_tready,
    input logic [63:0] s_ntc_tdata,
    input logic        tb_cutoff,
    input logic        ro_active,
    input logic        pin_valid,
    input logic        pin_ready,
    input logic [54:0] pin_beat,
    input logic        list_push,
    input logic        list_in_ready,
    input logic [ 5:0] list_count,
    input logic        grant_push,
    input logic        end_push,
    input logic        x_valid,
    input logic        x_ro,
    input logic [ 8:0] x_addr,
    input logic        f1_valid,
    input logic [ 8:0] f1_addr,
    input logic        ev_accepted,
    input logic [ 6:0] ev_miss
);

  // NOTICE PORT
  a_ready_needs_sys :
  assert property (@(posedge clk) disable iff (rst) s_ntc_tready |-> sys_ready && init_done);

  a_ready_low_readout :
  assert property (@(posedge clk) disable iff (rst) (tb_cutoff || ro_active) |-> !s_ntc_tready);

  a_ready_high_otherwise :
  assert property (@(posedge clk) disable iff (rst)
    sys_ready && init_done && !tb_cutoff && !ro_active |-> s_ntc_tready);

  a_stream_hold :
  assert property (@(posedge clk) disable iff (rst)
    s_ntc_tvalid && !s_ntc_tready |=> s_ntc_tvalid && $stable(
      s_ntc_tdata
  ));

  // STORE PIPELINE
  a_readout_after_sweep :
  assert property (@(posedge clk) disable iff (rst) x_valid |-> init_done);

  a_readout_clears :
  assert property (@(posedge clk) disable iff (rst)
    x_valid && x_ro |=> f1_valid && (f1_addr == $past(
      x_addr
  )));

  // PINNED GRANT LIST
  a_list_room :
  assert property (@(posedge clk) disable iff (rst) list_push |-> list_in_ready);

  a_list_one_push :
  assert property (@(posedge clk) disable iff (rst) !(grant_push && end_push));

  a_list_drained_at_cutoff :
  assert property (@(posedge clk) disable iff (rst) tb_cutoff |-> (list_count == 6'd0));

  a_pin_hold :
  assert property (@(posedge clk) disable iff (rst)
    pin_valid && !pin_ready |=> pin_valid && $stable(
      pin_beat
  ));

  // Grants of one list come by increasing offset, ended by a zero-word last beat.
  logic        list_open;
  logic [16:0] list_offset;

  always_ff @(posedge clk) begin
    if (rst) begin
      list_open <= 1'b0;
    end else if (pin_valid && pin_ready) begin
      list_open   <= !pin_beat[54];
      list_offset <= pin_beat[53:37];
    end
  end

  a_list_order :
  assert property (@(posedge clk) disable iff (rst)
    pin_valid && pin_ready && !pin_beat[54] && list_open |-> pin_beat[53:37] > list_offset);

  a_list_end_empty :
  assert property (@(posedge clk) disable iff (rst)
    pin_valid && pin_beat[54] |-> (pin_beat[36:20] == 17'd0));

  a_list_grant_words :
  assert property (@(posedge clk) disable iff (rst)
    pin_valid && !pin_beat[54] |-> (pin_beat[36:20] != 17'd0));

  // EVENTS
  a_accept_event :
  assert property (@(posedge clk) disable iff (rst)
    s_ntc_tvalid && s_ntc_tready |=> ev_accepted);

  a_front_miss_onehot :
  assert property (@(posedge clk) disable iff (rst) $onehot0(
      ev_miss[2:0]
  ));

  a_cell_miss_onehot :
  assert property (@(posedge clk) disable iff (rst) $onehot0(
      ev_miss[5:3]
  ));

  c_ntc_miss_truncated :
  cover property (@(posedge clk) disable iff (rst) ev_miss[6]);

  c_ntc_forward :
  cover property (@(posedge clk) disable iff (rst) x_valid && f1_valid && (f1_addr == x_addr));

  c_ntc_miss_late :
  cover property (@(posedge clk) disable iff (rst) ev_miss[`PK_NTC_LATE]);

  c_ntc_miss_horizon :
  cover property (@(posedge clk) disable iff (rst) ev_miss[`PK_NTC_HORIZON]);

  c_ntc_miss_no_slot :
  cover property (@(posedge clk) disable iff (rst) ev_miss[`PK_NTC_NO_SLOT]);

  c_ntc_miss_reassigned :
  cover property (@(posedge clk) disable iff (rst) ev_miss[`PK_NTC_REASSIGNED]);

  c_ntc_miss_disabled :
  cover property (@(posedge clk) disable iff (rst) ev_miss[`PK_NTC_DISABLED]);

  c_ntc_miss_expired :
  cover property (@(posedge clk) disable iff (rst) ev_miss[`PK_NTC_EXPIRED]);

  c_ntc_held :
  cover property (@(posedge clk) disable iff (rst) init_done && s_ntc_tvalid && !s_ntc_tready);

endmodule

bind pk_notice pk_notice_chk u_pk_notice_chk (
    .clk          (clk),
    .rst          (rst),
    .sys_ready    (sys_ready),
    .init_done    (init_done_reg),
    .s_ntc_tvalid (s_ntc_tvalid),
    .s_ntc_tready (s_ntc_tready),
    .s_ntc_tdata  (s_ntc_tdata),
    .tb_cutoff    (tb_cutoff),
    .ro_active    (ro_active_reg),
    .pin_valid    (pin_valid),
    .pin_ready    (pin_ready),
    .pin_beat     (list_data),
    .list_push    (p_valid_reg),
    .list_in_ready(list_in_ready),
    .list_count   (list_count),
    .grant_push   (x_grant && (x_words != 17'd0)),
    .end_push     (p_end_reg),
    .x_valid      (x_valid_reg),
    .x_ro         (x_ro_reg),
    .x_addr       (x_addr_reg),
    .f1_valid     (f1_valid_reg),
    .f1_addr      (f1_addr_reg),
    .ev_accepted  (ev_ntc_accepted),
    .ev_miss      (ev_ntc_miss)
);
