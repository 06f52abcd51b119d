// Assertions on the table read, the context ops, the windows and the EqD queue of pk_range.
`include "pk_defs.vh"

module pk_range_chk (
    input logic         clk,
    input logic         rst,
    input logic         tb_cutoff,
    input logic         onu_rd_en,
    input logic [  7:0] onu_rd_addr,
    input logic         onu_rd_gnt,
    input logic         onu_rd_valid,
    input logic         read_due,
    input logic         ctx_op_valid,
    input logic         ctx_op_ready,
    input logic [  7:0] ctx_op_addr,
    input logic [ 63:0] ctx_op_arg,
    input logic         op_push,
    input logic         opq_in_ready,
    input logic         q_push,
    input logic         q_in_ready,
    input logic         map_open,
    input logic         send,
    input logic [  3:0] cur_count,
    input logic [255:0] grant_en,
    input logic         pq_push,
    input logic         pq_in_ready,
    input logic         susp_push,
    input logic         susp_in_ready,
    input logic         done_push,
    input logic         done_in_ready,
    input logic         res_valid,
    input logic         res_ready,
    input logic [ 29:0] res_data,
    input logic         qw_valid,
    input logic         qw_ready,
    input logic [ 16:0] qw_start,
    input logic [ 16:0] qw_words,
    input logic [ 16:0] qw_allow,
    input logic         qw_head,
    input logic         win_take,
    input logic         win_out,
    input logic         cfg_swap,
    input logic [255:0] cfg_onu_changed,
    input logic [255:0] want,
    input logic         resp,
    input logic [  7:0] resp_onu,
    input logic         head_leave,
    input logic [  7:0] head_onu,
    input logic         fetch_drop,
    input logic [  7:0] fetch_onu
);

  // TABLE READ
  a_read_hold :
  assert property (@(posedge clk) disable iff (rst)
    onu_rd_en && !onu_rd_gnt |=> onu_rd_en && $stable(
      onu_rd_addr
  ));

  a_read_data :
  assert property (@(posedge clk) disable iff (rst) onu_rd_valid == read_due);

  // CONTEXT OPS AND QUEUES
  a_op_hold :
  assert property (@(posedge clk) disable iff (rst)
    ctx_op_valid && !ctx_op_ready |=> ctx_op_valid && $stable(
      ctx_op_addr
  ) && $stable(
      ctx_op_arg
  ));

  a_op_room :
  assert property (@(posedge clk) disable iff (rst) op_push |-> opq_in_ready);

  a_queue_room :
  assert property (@(posedge clk) disable iff (rst) q_push |-> q_in_ready);

  // EQD RECORDS AND GRANT ENABLES
  a_map_limit :
  assert property (@(posedge clk) disable iff (rst) send |-> cur_count < 4'd8);

  a_send_in_map :
  assert property (@(posedge clk) disable iff (rst) send |-> !map_open);

  a_pqueue_room :
  assert property (@(posedge clk) disable iff (rst) pq_push |-> pq_in_ready);

  a_suspend_room :
  assert property (@(posedge clk) disable iff (rst) susp_push |-> susp_in_ready);

  a_done_room :
  assert property (@(posedge clk) disable iff (rst) done_push |-> done_in_ready);

  // WINDOWS
  a_result_hold :
  assert property (@(posedge clk) disable iff (rst)
    res_valid && !res_ready |=> res_valid && $stable(
      res_data
  ));

  a_one_window :
  assert property (@(posedge clk) disable iff (rst) win_take |-> !win_out);

  // The second part was sized at the cutoff before, so only the frame end is
  // checked for it.
  a_part_allow :
  assert property (@(posedge clk) disable iff (rst)
    qw_valid && qw_words != '0 && qw_head |-> qw_words <= qw_allow);

  a_part_frame :
  assert property (@(posedge clk) disable iff (rst)
    qw_valid |-> 18'(qw_start) + 18'(qw_words) <= 18'(`PK_FRAME_WORDS));

  a_grant_at_cutoff :
  assert property (@(posedge clk) disable iff (rst) !tb_cutoff |=> $stable(grant_en));

  // REPLACED UPDATES
  // A swap that changes an ONU with an update still queued replaces that update
  // in its place. Until the table read of the swap is back, no entry of the ONU
  // may leave, whether sent or dropped. An update sent in the swap cycle itself
  // went out before the swap.
  logic [255:0] replaced_reg;

  always_ff @(posedge clk) begin
    logic [255:0] next;
    next = replaced_reg;
    if (resp) next[resp_onu] = 1'b0;
    if (cfg_swap) begin
      next = next | (cfg_onu_changed & want);
      if (send) next[head_onu] = 1'b0;
    end
    replaced_reg <= rst ? '0 : next;
  end

  a_replaced_head_stays :
  assert property (@(posedge clk) disable iff (rst) head_leave |-> !replaced_reg[head_onu]);

  a_replaced_fetch_stays :
  assert property (@(posedge clk) disable iff (rst) fetch_drop |-> !replaced_reg[fetch_onu]);


  // COVERAGE
  c_range_ok :
  cover property (@(posedge clk) disable iff (rst) res_valid && res_ready && res_data[29]);
  c_range_fail :
  cover property (@(posedge clk) disable iff (rst) res_valid && res_ready && !res_data[29]);
  c_range_qw_tail :
  cover property (@(posedge clk) disable iff (rst) qw_valid && qw_ready && !qw_head);

endmodule

bind pk_range pk_range_chk u_pk_range_chk (
    .clk         (clk),
    .rst         (rst),
    .tb_cutoff   (tb_cutoff),
    .onu_rd_en   (onu_rd_en),
    .onu_rd_addr (onu_rd_addr),
    .onu_rd_gnt  (onu_rd_gnt),
    .onu_rd_valid(onu_rd_valid),
    .read_due    (r3_valid_reg),
    .ctx_op_valid(ctx_op_valid),
    .ctx_op_ready(ctx_op_ready),
    .ctx_op_addr (ctx_op_addr),
    .ctx_op_arg  (ctx_op_arg),
    .op_push     (op_push),
    .opq_in_ready(opq_in_ready),
    .q_push      (q_push),
    .q_in_ready  (q_in_ready),
    .map_open    (map_open),
    .send        (send),
    .cur_count   (cur_count),
    .grant_en    (grant_en),
    .pq_push     (pq_push),
    .pq_in_ready (pq_in_ready),
    .susp_push   (mon_suspend_valid),
    .susp_in_ready(susp_in_ready),
    .done_push   (walk_serve),
    .done_in_ready(dn_in_ready),
    .res_valid   (res_valid),
    .res_ready   (res_ready),
    .res_data    ({res_ok, res_onu, res_eqd}),
    .qw_valid    (qw_valid),
    .qw_ready    (qw_ready),
    .qw_start    (qw_start),
    .qw_words    (qw_words),
    .qw_allow    (cfg_qw_allow),
    .qw_head     (qw_info[`PK_QWI_HEAD]),
    .win_take    (u_win.take),
    .win_out     (u_win.out_reg),
    .cfg_swap    (cfg_swap),
    .cfg_onu_changed(cfg_onu_changed),
    .want        (want_reg),
    .resp        (resp),
    .resp_onu    (resp_onu),
    .head_leave  (head_leave),
    .head_onu    (head_onu),
    .fetch_drop  (fetch_drop),
    .fetch_onu   (fetch_onu)
);
