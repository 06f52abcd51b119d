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
    input logic        cutoff_drop,
    input logic        pin_valid,
    input logic        pin_ready,
    input logic [54:0] pin_beat,
    input logic        list_push,
    input logic        list_push_grant,
    input logic        list_push_last,
    input logic        list_start,
    input logic        list_clear,
    input logic        wr_bank,
    input logic        rd_bank,
    input logic [ 1:0] bank_in_ready,
    input logic [11:0] bank_count,
    input logic [ 6:0] expire_left,
    input logic [ 6:0] expire_add,
    input logic        expire_step,
    input logic        list_hide,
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

  // PINNED GRANT LISTS
  a_list_room :
  assert property (@(posedge clk) disable iff (rst)
    list_push && !list_clear |-> bank_in_ready[wr_bank]);

  // Two read-outs at most: a list that drops none takes an empty bank.
  a_list_bank_free :
  assert property (@(posedge clk) disable iff (rst)
    list_start && !list_clear |-> (bank_count[(!wr_bank)*6+:6] == 6'd0));

  // Every list ends with exactly one last beat, also one that a cutoff cut short.
  logic list_pending;

  always_ff @(posedge clk) begin
    if (rst) list_pending <= 1'b0;
    else list_pending <= list_start || (list_pending && !(list_push && list_push_last));
  end

  a_list_one_end :
  assert property (@(posedge clk) disable iff (rst)
    list_start |-> !list_pending || (list_push && list_push_last));

  a_list_end_open :
  assert property (@(posedge clk) disable iff (rst) list_push && list_push_last |-> list_pending);

  // A drop clears its bank four cycles after the pulse, and the planner sees
  // nothing from the pulse until then.
  a_drop_clear :
  assert property (@(posedge clk) disable iff (rst) cutoff_drop |-> ##4 list_clear);

  a_clear_after_drop :
  assert property (@(posedge clk) disable iff (rst) list_clear |-> $past(
      cutoff_drop, 4
  ));

  a_drop_hidden :
  assert property (@(posedge clk) disable iff (rst) list_hide |-> !pin_valid);

  a_hide_in_drop :
  assert property (@(posedge clk) disable iff (rst)
    list_hide |-> cutoff_drop || $past(
      cutoff_drop, 1
  ) || $past(
      cutoff_drop, 2
  ) || $past(
      cutoff_drop, 3
  ) || $past(
      cutoff_drop, 4
  ));

  // Grant beats of each bank, counted here from the pushes and the pops. A
  // dropped list owes one expiry per grant beat, and none of its beats may
  // have reached the planner, so the debt equals the count the block keeps.
  logic [5:0] bank_grants[2];
  logic [7:0] owed;
  logic       step_last;

  always_ff @(posedge clk) begin
    if (rst) begin
      bank_grants[0] <= 6'd0;
      bank_grants[1] <= 6'd0;
      owed <= 8'd0;
      step_last <= 1'b0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (list_clear && (wr_bank == b[0])) bank_grants[b] <= 6'd0;
        else
          bank_grants[b] <= bank_grants[b] +
              6'(list_push && list_push_grant && (wr_bank == b[0])) -
              6'(pin_valid && pin_ready && (rd_bank == b[0]) && (pin_beat[36:20] != 17'd0));
      end
      owed <= owed - 8'(step_last) +
          (list_clear ? 8'(bank_grants[wr_bank]) + 8'(list_push && list_push_grant) : 8'd0);
      step_last <= expire_step;
    end
  end

  a_drop_owed :
  assert property (@(posedge clk) disable iff (rst) {1'b0, expire_left} == owed);

  a_drop_add :
  assert property (@(posedge clk) disable iff (rst)
    list_clear |-> expire_add == 7'(bank_grants[wr_bank] + 6'(list_push && list_push_grant)));

  a_drop_no_wrap :
  assert property (@(posedge clk) disable iff (rst) {1'b0, expire_left} + {1'b0, expire_add} < 8'd128);

  // A beat that is not taken stays, unless a drop withdraws its list.
  a_pin_hold :
  assert property (@(posedge clk) disable iff (rst)
    pin_valid && !pin_ready |=> list_hide || (pin_valid && $stable(
      pin_beat
  )));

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
    pin_valid && pin_ready && (pin_beat[36:20] != 17'd0) && list_open |->
      pin_beat[53:37] > list_offset);

  a_list_end_empty :
  assert property (@(posedge clk) disable iff (rst)
    pin_valid && pin_beat[54] && (pin_beat[36:20] == 17'd0) |-> (pin_beat[53:0] == 54'd0));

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

  c_ntc_list_drop :
  cover property (@(posedge clk) disable iff (rst) list_clear && (expire_add != 7'd0));

  c_ntc_drop_behind :
  cover property (@(posedge clk) disable iff (rst)
    list_clear && (bank_count[(!wr_bank)*6+:6] != 6'd0));

  c_ntc_cut_short :
  cover property (@(posedge clk) disable iff (rst) list_start && list_push && list_push_last);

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
    .cutoff_drop  (cutoff_drop),
    .pin_valid    (pin_valid),
    .pin_ready    (pin_ready),
    .pin_beat     (list_data),
    .list_push    (p_valid_reg),
    .list_push_grant(p_grant_reg),
    .list_push_last(p_data_reg[54]),
    .list_start   (list_start),
    .list_clear   (list_clear),
    .wr_bank      (wr_bank_reg),
    .rd_bank      (rd_bank_reg),
    .bank_in_ready(bank_in_ready),
    .bank_count   (bank_count),
    .expire_left  (expire_left_reg),
    .expire_add   (expire_add),
    .expire_step  (expire_step),
    .list_hide    (list_hide),
    .x_valid      (x_valid_reg),
    .x_ro         (x_ro_reg),
    .x_addr       (x_addr_reg),
    .f1_valid     (f1_valid_reg),
    .f1_addr      (f1_addr_reg),
    .ev_accepted  (ev_ntc_accepted),
    .ev_miss      (ev_ntc_miss)
);
