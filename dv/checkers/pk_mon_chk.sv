// Invariants of the arrival monitor and the ONU-context op merge.
`include "pk_defs.vh"

module pk_mon_list_chk #(
    parameter int DEPTH = 32,
    parameter int PW = 5,
    parameter int CW = 6
) (
    input logic             clk,
    input logic             rst,
    input logic             flush,
    input logic             load_valid,
    input logic [     19:0] load_reset,
    input logic [     19:0] load_open,
    input logic [     19:0] load_close,
    input logic [     19:0] load_extent,
    input logic             push,
    input logic             decide,
    input logic             retire,
    input logic             matched,
    input logic             match_window,
    input logic             unmatched,
    input logic [DEPTH-1:0] eligible,
    input logic [   PW-1:0] pick,
    input logic [DEPTH-1:0] valid_reg,
    input logic [DEPTH-1:0] taken_reg,
    input logic [DEPTH-1:0] decided_reg,
    input logic [   PW-1:0] head_reg,
    input logic [   PW-1:0] next_reg,
    input logic [   PW-1:0] tail_reg,
    input logic [   CW-1:0] used_reg,
    input logic [   CW-1:0] open_count_reg
);

  // OCCUPANCY
  a_used_bound :
  assert property (@(posedge clk) disable iff (rst) 32'(used_reg) <= DEPTH);
  a_open_within_used :
  assert property (@(posedge clk) disable iff (rst) open_count_reg <= used_reg);
  a_used_is_valid :
  assert property (@(posedge clk) disable iff (rst) 32'(used_reg) == 32'($countones(valid_reg)));
  a_tail_after_head :
  assert property (@(posedge clk) disable iff (rst) PW'(head_reg + PW'(used_reg)) == tail_reg);
  a_next_after_head :
  assert property (@(posedge clk) disable iff (rst)
      PW'(next_reg + PW'(open_count_reg)) == tail_reg);

  // Every expected burst of a sent frame must find room, or it goes unmonitored.
  a_no_overflow :
  assert property (@(posedge clk) disable iff (rst || flush) load_valid |-> push);

  // LOADED TIMES
  // Times are a frame tag over a word, a later tag one to three frames ahead.
  function automatic bit time_le(logic [19:0] a, logic [19:0] b);
    logic [2:0] ahead;
    ahead = b[19:17] - a[19:17];
    return (ahead == 3'd0) ? (a[16:0] <= b[16:0]) : !ahead[2];
  endfunction

  function automatic bit in_frame(logic [19:0] t);
    return 32'(t[16:0]) < `PK_FRAME_WORDS;
  endfunction

  // Every entry, a window part too, holds a lock window that is not empty,
  // with each time on a word of its frame.
  a_load_words :
  assert property (@(posedge clk) disable iff (rst) push |-> in_frame(load_reset) &&
      in_frame(load_open) && in_frame(load_close) && in_frame(load_extent));
  a_load_lock_window :
  assert property (@(posedge clk) disable iff (rst) push |-> time_le(load_open, load_close) &&
      time_le(load_close, load_extent));

  // ORDER
  a_retire_decided :
  assert property (@(posedge clk) disable iff (rst) retire |-> decided_reg[head_reg]);
  a_decide_live :
  assert property (@(posedge clk) disable iff (rst) decide |-> valid_reg[next_reg] &&
      !decided_reg[next_reg]);

  // MATCH
  a_one_outcome :
  assert property (@(posedge clk) disable iff (rst) !(matched && unmatched));
  a_pick_eligible :
  assert property (@(posedge clk) disable iff (rst) matched |-> eligible[pick]);
  a_burst_once :
  assert property (@(posedge clk) disable iff (rst) matched && !match_window |->
      !taken_reg[pick]);

endmodule

module pk_mon_chk (
    input logic       clk,
    input logic       rst,
    input logic       err_miss_reg,
    input logic       err_valid_reg,
    input logic       op_room,
    input logic       block_reset,
    input logic       eqd_done_valid,
    input logic       reset_room,
    input logic       miss_limit,
    input logic       window_suspend,
    input logic       susp_room,
    input logic       ctx_op_valid,
    input logic       ctx_op_ready,
    input logic [2:0] ctx_op_code,
    input logic       ctx_op_rvalid,
    input logic       track_valid,
    input logic       mon_eqd_valid,
    input logic       mon_eqd_ready,
    input logic [7:0] mon_eqd_onu,
    input logic [1:0] ev_rogue
);

  // QUEUES
  // No event of the monitor is ever dropped for want of room.
  a_op_room :
  assert property (@(posedge clk) disable iff (rst) (err_miss_reg || err_valid_reg) |-> op_room);
  a_reset_room :
  assert property (@(posedge clk) disable iff (rst) (block_reset || eqd_done_valid) |->
      reset_room);
  a_susp_room :
  assert property (@(posedge clk) disable iff (rst) (miss_limit || window_suspend) |->
      susp_room);

  // CONTEXT PORT
  a_op_code :
  assert property (@(posedge clk) disable iff (rst) ctx_op_valid |-> ctx_op_code == 3'd7);
  a_answer_tracked :
  assert property (@(posedge clk) disable iff (rst) ctx_op_rvalid |-> track_valid);

  // EQD UPDATE HANDSHAKE
  a_eqd_stable :
  assert property (@(posedge clk) disable iff (rst) mon_eqd_valid && !mon_eqd_ready |=>
      mon_eqd_valid && $stable(mon_eqd_onu));

  a_rogue_bound :
  assert property (@(posedge clk) disable iff (rst) ev_rogue <= 2'd2);


  // COVERAGE
  c_mon_miss_limit :
  cover property (@(posedge clk) disable iff (rst) miss_limit);
  c_mon_window_suspend :
  cover property (@(posedge clk) disable iff (rst) window_suspend);
  c_mon_eqd_update :
  cover property (@(posedge clk) disable iff (rst) mon_eqd_valid && mon_eqd_ready);
  c_mon_rogue :
  cover property (@(posedge clk) disable iff (rst) ev_rogue != 2'd0);

endmodule

module pk_ctx_arb_chk (
    input logic clk,
    input logic rst,
    input logic range_op_valid,
    input logic range_op_ready,
    input logic mon_op_valid,
    input logic mon_op_ready,
    input logic onu_op_valid,
    input logic onu_op_ready,
    input logic onu_op_rvalid,
    input logic owner_valid,
    input logic range_op_rvalid,
    input logic mon_op_rvalid
);

  a_one_taken :
  assert property (@(posedge clk) disable iff (rst)
      !(range_op_valid && range_op_ready && mon_op_valid && mon_op_ready));
  a_taken_is_issued :
  assert property (@(posedge clk) disable iff (rst)
      ((range_op_valid && range_op_ready) || (mon_op_valid && mon_op_ready)) ==
      (onu_op_valid && onu_op_ready));
  a_answer_owned :
  assert property (@(posedge clk) disable iff (rst) onu_op_rvalid |-> owner_valid);
  a_answer_routed :
  assert property (@(posedge clk) disable iff (rst) onu_op_rvalid |->
      (range_op_rvalid ^ mon_op_rvalid));

  // A client taken while the other waits is not taken again in the next cycle
  // if the other still waits.
  a_turn_range :
  assert property (@(posedge clk) disable iff (rst)
      mon_op_valid && mon_op_ready && range_op_valid |=>
      !(mon_op_valid && mon_op_ready && range_op_valid));
  a_turn_mon :
  assert property (@(posedge clk) disable iff (rst)
      range_op_valid && range_op_ready && mon_op_valid |=>
      !(range_op_valid && range_op_ready && mon_op_valid));

endmodule

bind pk_mon_list pk_mon_list_chk #(
    .DEPTH(DEPTH),
    .PW   (PW),
    .CW   (CW)
) u_pk_mon_list_chk (
    .clk           (clk),
    .rst           (rst),
    .flush         (flush),
    .load_valid    (load_valid),
    .load_reset    (load_reset),
    .load_open     (load_open),
    .load_close    (load_close),
    .load_extent   (load_extent),
    .push          (push),
    .decide        (decide),
    .retire        (retire),
    .matched       (matched),
    .match_window  (match_window),
    .unmatched     (unmatched),
    .eligible      (eligible),
    .pick          (pick),
    .valid_reg     (valid_reg),
    .taken_reg     (taken_reg),
    .decided_reg   (decided_reg),
    .head_reg      (head_reg),
    .next_reg      (next_reg),
    .tail_reg      (tail_reg),
    .used_reg      (used_reg),
    .open_count_reg(open_count_reg)
);

bind pk_mon pk_mon_chk u_pk_mon_chk (
    .clk           (clk),
    .rst           (rst),
    .err_miss_reg  (err_miss_reg),
    .err_valid_reg (err_valid_reg),
    .op_room       (op_room),
    .block_reset   (block_reset),
    .eqd_done_valid(eqd_done_valid),
    .reset_room    (reset_room),
    .miss_limit    (miss_limit),
    .window_suspend(window_suspend),
    .susp_room     (susp_room),
    .ctx_op_valid  (ctx_op_valid),
    .ctx_op_ready  (ctx_op_ready),
    .ctx_op_code   (ctx_op_code),
    .ctx_op_rvalid (ctx_op_rvalid),
    .track_valid   (track_valid),
    .mon_eqd_valid (mon_eqd_valid),
    .mon_eqd_ready (mon_eqd_ready),
    .mon_eqd_onu   (mon_eqd_onu),
    .ev_rogue      (ev_rogue)
);

bind pk_ctx_arb pk_ctx_arb_chk u_pk_ctx_arb_chk (
    .clk            (clk),
    .rst            (rst),
    .range_op_valid (range_op_valid),
    .range_op_ready (range_op_ready),
    .mon_op_valid   (mon_op_valid),
    .mon_op_ready   (mon_op_ready),
    .onu_op_valid   (onu_op_valid),
    .onu_op_ready   (onu_op_ready),
    .onu_op_rvalid  (onu_op_rvalid),
    .owner_valid    (owner_valid),
    .range_op_rvalid(range_op_rvalid),
    .mon_op_rvalid  (mon_op_rvalid)
);
