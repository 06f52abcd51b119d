// Interface and pipeline assertions of pk_dba, bound to every instance.
`include "pk_defs.vh"

module pk_dba_chk (
    input logic                   clk,
    input logic                   rst,
    input logic                   dba_init_done,
    input logic                   run_start,
    input logic                   cap_valid,
    input logic                   sla_rd_en,
    input logic                   sla_rd_valid,
    input logic                   onu_rd_en,
    input logic                   onu_rd_valid,
    input logic                   ctx_active,
    input logic                   ctx_gap,
    input logic                   ctx_rd_en,
    input logic [`PK_ALLOC_W-1:0] ctx_rd_addr,
    input logic                   ctx_wr_en,
    input logic [`PK_ALLOC_W-1:0] ctx_wr_addr,
    input logic                   gnt_valid,
    input logic                   gnt_first,
    input logic                   gnt_last,
    input logic [`PK_GRANT_W-1:0] gnt_words,
    input logic                   dba_busy,
    input logic                   dba_done,
    input logic                   ev_stale,
    input logic                   ev_cut,
    input logic [ `PK_WORD_W-1:0] cap_left,
    input logic [            9:0] recs_left,
    input logic                   sweep_done,
    input logic                   pass_idle
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  // TABLE AND CONTEXT PORTS
  a_sla_latency :
  assert property (sla_rd_valid == $past(sla_rd_en, 3))
  else $error("sla_rd_valid is not 3 cycles after sla_rd_en");
  a_onu_latency :
  assert property (onu_rd_valid == $past(onu_rd_en, 3))
  else $error("onu_rd_valid is not 3 cycles after onu_rd_en");
  a_sla_ctx_paired :
  assert property (sla_rd_en == ctx_rd_en);
  a_ctx_rd_active :
  assert property (ctx_rd_en |-> ctx_active && !ctx_gap);
  a_ctx_wr_active :
  assert property (ctx_wr_en |-> ctx_active && !ctx_gap);
  a_gap_in_run :
  assert property (ctx_gap |-> ctx_active);

  // Every entry read in a pass is written back before it can be read again.
  a_no_read_of_write :
  assert property (ctx_rd_en && ctx_wr_en |-> ctx_rd_addr != ctx_wr_addr);

  // GRANT BEATS
  a_gnt_in_run :
  assert property (gnt_valid |-> dba_busy);
  a_first_valid :
  assert property (gnt_first |-> gnt_valid);
  a_last_valid :
  assert property (gnt_last |-> gnt_valid);
  a_words_bound :
  assert property (gnt_valid |-> gnt_words <= `PK_GRANT_W'(`PK_FRAME_WORDS));

  // A beat marked first may not come while the previous ONU group is open.
  logic group_open;
  always_ff @(posedge clk) begin
    if (rst) group_open <= 1'b0;
    else if (gnt_valid) group_open <= !gnt_last;
  end
  a_first_after_last :
  assert property (gnt_valid && group_open |-> !gnt_first);
  a_first_opens :
  assert property (gnt_valid && !group_open |-> gnt_first);
  a_done_closed :
  assert property (dba_done |-> !group_open);

  // RUN CONTROL
  a_done_pulse :
  assert property (dba_done |=> !dba_done);
  a_done_ends_busy :
  assert property (dba_done |=> !dba_busy);
  a_cut_with_done :
  assert property (ev_cut |-> dba_done);
  a_stale_in_run :
  assert property (ev_stale |-> dba_busy);
  a_active_busy :
  assert property (ctx_active == dba_busy);
  a_start_idle :
  assert property (run_start |-> !dba_busy && dba_init_done);
  a_no_access_before_init :
  assert property (!dba_init_done |-> !ctx_rd_en && !ctx_wr_en && !sla_rd_en);

  // PIPELINE INVARIANTS
  a_cap_bound :
  assert property (cap_left <= `PK_WORD_W'(`PK_FRAME_WORDS));
  a_recs_bound :
  assert property (recs_left <= 10'd512);
  a_gap_drained :
  assert property (ctx_gap |-> sweep_done && pass_idle);

  // COVERAGE
  c_dba_cut :
  cover property (ev_cut);
  c_dba_stale :
  cover property (ev_stale);
  c_dba_gap :
  cover property (ctx_gap);
  c_dba_cap_in_run :
  cover property (cap_valid && dba_busy);

  c_dba_rec_limit :
  cover property (dba_busy && recs_left == 10'd0);

endmodule

bind pk_dba pk_dba_chk u_pk_dba_chk (
    .clk(clk),
    .rst(rst),
    .dba_init_done(dba_init_done),
    .run_start(run_start),
    .cap_valid(cap_valid),
    .sla_rd_en(sla_rd_en),
    .sla_rd_valid(sla_rd_valid),
    .onu_rd_en(onu_rd_en),
    .onu_rd_valid(onu_rd_valid),
    .ctx_active(ctx_active),
    .ctx_gap(ctx_gap),
    .ctx_rd_en(ctx_rd_en),
    .ctx_rd_addr(ctx_rd_addr),
    .ctx_wr_en(ctx_wr_en),
    .ctx_wr_addr(ctx_wr_addr),
    .gnt_valid(gnt_valid),
    .gnt_first(gnt_first),
    .gnt_last(gnt_last),
    .gnt_words(gnt_words),
    .dba_busy(dba_busy),
    .dba_done(dba_done),
    .ev_stale(ev_stale),
    .ev_cut(ev_cut),
    .cap_left(cap_left),
    .recs_left(u_pass.u_take.recs_reg),
    .sweep_done(sweep_done),
    .pass_idle(pass_idle)
);
