// Assertions on the report stream, the SLA lookup and the op port of pk_rpt.
`include "pk_defs.vh"
module pk_rpt_chk (
    input logic        clk,
    input logic        rst,
    input logic        sys_ready,
    input logic        s_rpt_tvalid,
    input logic        s_rpt_tready,
    input logic [63:0] s_rpt_tdata,
    input logic        sla_rd_en,
    input logic [ 9:0] sla_rd_addr,
    input logic        sla_rd_gnt,
    input logic        sla_rd_valid,
    input logic        lookup_due,
    input logic        ctx_op_valid,
    input logic        ctx_op_ready,
    input logic [ 9:0] ctx_op_addr,
    input logic [63:0] ctx_op_arg,
    input logic        opq_push,
    input logic        opq_in_ready,
    input logic        rpt_drained,
    input logic        tb_cutoff,
    input logic [31:0] tb_frame,
    input logic        run_cutoff,
    input logic        cutoff_drop,
    input logic        kept,
    input logic [31:0] kept_frame,
    input logic        run_push,
    input logic        run_last_valid,
    input logic [15:0] run_frame_new,
    input logic [15:0] run_frame_last,
    input logic        moved_wr_en,
    input logic        moved_wr_bank,
    input logic        moved_bank,
    input logic        moved_rd_en,
    input logic [ 4:0] moved_rd_word,
    input logic [ 4:0] moved_wr_word,
    input logic        req_advance,
    input logic        d1_valid,
    input logic        kept_hit,
    input logic        ev_accepted,
    input logic [ 5:0] ev_drop
);

  // REPORT STREAM
  a_ready_needs_sys :
  assert property (@(posedge clk) disable iff (rst) s_rpt_tready |-> sys_ready);

  a_stream_hold :
  assert property (@(posedge clk) disable iff (rst)
    s_rpt_tvalid && !s_rpt_tready |=> s_rpt_tvalid && $stable(
      s_rpt_tdata
  ));

  // SLA LOOKUP
  a_lookup_hold :
  assert property (@(posedge clk) disable iff (rst)
    sla_rd_en && !sla_rd_gnt |=> sla_rd_en && $stable(
      sla_rd_addr
  ));

  a_lookup_data :
  assert property (@(posedge clk) disable iff (rst) sla_rd_valid == lookup_due);

  // CONTEXT OPS
  a_op_hold :
  assert property (@(posedge clk) disable iff (rst)
    ctx_op_valid && !ctx_op_ready |=> ctx_op_valid && $stable(
      ctx_op_addr
  ) && $stable(
      ctx_op_arg
  ));

  a_op_room :
  assert property (@(posedge clk) disable iff (rst) opq_push |-> opq_in_ready);

  // EVENTS
  a_drop_onehot :
  assert property (@(posedge clk) disable iff (rst) $onehot0(
      ev_drop
  ) && !(ev_accepted && (ev_drop != 0)));

  a_drained_pulse :
  assert property (@(posedge clk) disable iff (rst) rpt_drained |=> !rpt_drained);

  // KEPT CUTOFF
  // Every cutoff starts a drain or is kept. One that comes while another is
  // kept and starts no drain replaces it and gives a drop the cycle after.
  a_cutoff_taken :
  assert property (@(posedge clk) disable iff (rst) tb_cutoff |=> run_cutoff || kept);

  a_replace_drops :
  assert property (@(posedge clk) disable iff (rst) tb_cutoff && kept |=> run_cutoff || cutoff_drop);

  a_drop_replaces :
  assert property (@(posedge clk) disable iff (rst)
    cutoff_drop |-> !run_cutoff && kept && $past(
      kept
  ) && $past(
      tb_cutoff
  ) && (kept_frame == $past(
      tb_frame
  )));

  // RUN RECORD
  // The record of six runs reaches back to frame N - 2 only with one run per frame number.
  a_run_frame_order :
  assert property (@(posedge clk) disable iff (rst)
    run_push && run_last_valid |-> (16'(run_frame_new - run_frame_last) inside {[16'd1 : 16'd32767]}));

  // MOVED BITS
  // pk_csr writes only the bank of the next swap, so the bank pk_rpt reads stays whole.
  a_moved_bank :
  assert property (@(posedge clk) disable iff (rst) moved_wr_en |-> moved_wr_bank != moved_bank);

  // A write leaves the word read in the same cycle undefined in its bank, so a
  // report read then must not pick that bank at d1, even after a swap.
  logic [1:0] req_clash_reg = 2'b00;
  logic [1:0] d1_clash_reg = 2'b00;

  always_ff @(posedge clk) begin
    if (moved_rd_en) begin
      req_clash_reg <= (moved_wr_en && (moved_wr_word == moved_rd_word)) ?
          (2'b01 << moved_wr_bank) : 2'b00;
    end
    if (req_advance) d1_clash_reg <= req_clash_reg;
  end

  a_moved_clash :
  assert property (@(posedge clk) disable iff (rst) d1_valid |-> !d1_clash_reg[moved_bank]);

  // COVERAGE
  c_rpt_kept :
  cover property (@(posedge clk) disable iff (rst) kept_hit);
  c_rpt_cutoff_drop :
  cover property (@(posedge clk) disable iff (rst) cutoff_drop);
  c_rpt_stall :
  cover property (@(posedge clk) disable iff (rst) sys_ready && s_rpt_tvalid && !s_rpt_tready);
  c_rpt_drop_range :
  cover property (@(posedge clk) disable iff (rst) ev_drop[`PK_DROP_RANGE]);
  c_rpt_drop_disabled :
  cover property (@(posedge clk) disable iff (rst) ev_drop[`PK_DROP_DISABLED]);
  c_rpt_drop_onu :
  cover property (@(posedge clk) disable iff (rst) ev_drop[`PK_DROP_ONU]);
  c_rpt_drop_inactive :
  cover property (@(posedge clk) disable iff (rst) ev_drop[`PK_DROP_INACTIVE]);
  c_rpt_drop_rsvd :
  cover property (@(posedge clk) disable iff (rst) ev_drop[`PK_DROP_RSVD]);
  c_rpt_drop_tag :
  cover property (@(posedge clk) disable iff (rst) ev_drop[`PK_DROP_TAG]);

endmodule

bind pk_rpt pk_rpt_chk u_pk_rpt_chk (
    .clk           (clk),
    .rst           (rst),
    .sys_ready     (sys_ready),
    .s_rpt_tvalid  (s_rpt_tvalid),
    .s_rpt_tready  (s_rpt_tready),
    .s_rpt_tdata   (s_rpt_tdata),
    .sla_rd_en     (sla_rd_en),
    .sla_rd_addr   (sla_rd_addr),
    .sla_rd_gnt    (sla_rd_gnt),
    .sla_rd_valid  (sla_rd_valid),
    .lookup_due    (d3_valid_reg && !d3_rsvd_reg && !d3_range_reg),
    .ctx_op_valid  (ctx_op_valid),
    .ctx_op_ready  (ctx_op_ready),
    .ctx_op_addr   (ctx_op_addr),
    .ctx_op_arg    (ctx_op_arg),
    .opq_push      (apply),
    .opq_in_ready  (opq_in_ready),
    .rpt_drained   (rpt_drained),
    .tb_cutoff     (tb_cutoff),
    .tb_frame      (tb_frame),
    .run_cutoff    (run_cutoff),
    .cutoff_drop   (cutoff_drop),
    .kept          (kept_reg),
    .kept_frame    (kept_frame_reg),
    .run_push      (drain_end),
    .run_last_valid(run_valid_reg[0]),
    .run_frame_new (cut_frame_reg + 16'd2),
    .run_frame_last(run_frame_reg[0]),
    .moved_wr_en   (moved_wr_en),
    .moved_wr_bank (moved_wr_addr[`PK_ALLOC_W]),
    .moved_bank    (moved_bank_reg),
    .moved_rd_en   (fifo_pop),
    .moved_rd_word (fifo_out_data[`PK_ALLOC_W-1:MOVED_SEL_W]),
    .moved_wr_word (moved_wr_addr[`PK_ALLOC_W-1:MOVED_SEL_W]),
    .req_advance   (req_advance),
    .d1_valid      (d1_valid_reg),
    .kept_hit      (d1_valid_reg && d1_kept && !d1_before_swap && |(run_old_reg & run_valid_reg)),
    .ev_accepted   (ev_accepted),
    .ev_drop       (ev_drop)
);
