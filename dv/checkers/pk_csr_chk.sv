module pk_csr_chk (
    input logic         clk,
    input logic         rst,
    input logic         aclk,
    input logic         aresetn,
    input logic         awready,
    input logic         wready,
    input logic         arready,
    input logic         bvalid,
    input logic         bready,
    input logic [  1:0] bresp,
    input logic         rvalid,
    input logic         rready,
    input logic [  1:0] rresp,
    input logic [ 31:0] rdata,
    input logic         hs_req,
    input logic         req_write,
    input logic [ 11:0] req_addr,
    input logic [ 31:0] req_wdata,
    input logic         sys_ready,
    input logic         tb_sf_start,
    input logic         cfg_swap,
    input logic         dba_sla_rd_en,
    input logic         rpt_sla_rd_en,
    input logic         rpt_sla_rd_gnt,
    input logic         sla_rd_valid_dba,
    input logic         sla_rd_valid_rpt,
    input logic         dba_onu_rd_en,
    input logic         range_onu_rd_en,
    input logic         range_onu_rd_gnt,
    input logic         onu_rd_valid_dba,
    input logic         onu_rd_valid_range,
    input logic         dbg_req,
    input logic         dbg_sel,
    input logic [  9:0] dbg_addr,
    input logic         dbg_ack,
    input logic         stat_req,
    input logic [  1:0] stat_op,
    input logic [  9:0] stat_index,
    input logic         stat_sel,
    input logic         stat_ack,
    input logic         disc_log_pop,
    input logic         disc_log_valid,
    input logic         chk_busy,
    input logic         chk_sla_rd_en,
    input logic         chk_onu_rd_en,
    input logic         sla_sh_gnt,
    input logic         onu_sh_gnt,
    input logic         commit_pending,
    input logic [  2:0] win_state,
    input logic [  2:0] win_table,
    input logic         win_write,
    input logic         tbl_write,
    input logic [127:0] tbl_data,
    input logic [127:0] sla_sh_rd_data,
    input logic [ 63:0] onu_sh_rd_data
);

  localparam logic [2:0] W_SH = 3'd3;
  localparam logic [2:0] W_SH_WAIT = 3'd4;

  // AXI RESPONSES
  a_bvalid_hold :
  assert property (@(posedge aclk) disable iff (!aresetn) bvalid && !bready |=> bvalid && $stable(
      bresp
  ));

  a_rvalid_hold :
  assert property (@(posedge aclk) disable iff (!aresetn) rvalid && !rready |=> rvalid && $stable(
      rresp
  ) && $stable(
      rdata
  ));

  a_one_response :
  assert property (@(posedge aclk) disable iff (!aresetn) !(bvalid && rvalid));

  a_no_accept_in_response :
  assert property (@(posedge aclk) disable iff (!aresetn)
                   (bvalid || rvalid) |-> !awready && !wready && !arready);

  // CROSSING PAYLOAD
  a_payload_stable :
  assert property (@(posedge aclk) disable iff (!aresetn) hs_req && $past(
      hs_req
  ) |-> $stable(
      req_write
  ) && $stable(
      req_addr
  ) && $stable(
      req_wdata
  ));

  // SWAP
  a_swap_at_sf :
  assert property (@(posedge clk) disable iff (rst) cfg_swap |-> $past(tb_sf_start));

  a_swap_pulse :
  assert property (@(posedge clk) disable iff (rst) cfg_swap |=> !cfg_swap);

  // TABLE READ PORTS
  a_sla_dba_latency :
  assert property (@(posedge clk) disable iff (rst) dba_sla_rd_en |-> ##3 sla_rd_valid_dba);

  a_sla_dba_valid :
  assert property (@(posedge clk) disable iff (rst) sla_rd_valid_dba |-> $past(dba_sla_rd_en, 3));

  a_onu_dba_latency :
  assert property (@(posedge clk) disable iff (rst) dba_onu_rd_en |-> ##3 onu_rd_valid_dba);

  a_rpt_gnt :
  assert property (@(posedge clk) disable iff (rst)
                   rpt_sla_rd_gnt |-> rpt_sla_rd_en && !dba_sla_rd_en);

  a_rpt_latency :
  assert property (@(posedge clk) disable iff (rst) rpt_sla_rd_gnt |-> ##3 sla_rd_valid_rpt);

  a_rpt_valid :
  assert property (@(posedge clk) disable iff (rst) sla_rd_valid_rpt |-> $past(rpt_sla_rd_gnt, 3));

  a_range_gnt :
  assert property (@(posedge clk) disable iff (rst)
                   range_onu_rd_gnt |-> range_onu_rd_en && !dba_onu_rd_en);

  a_range_latency :
  assert property (@(posedge clk) disable iff (rst) range_onu_rd_gnt |-> ##3 onu_rd_valid_range);

  // DEBUG READS
  a_dbg_hold :
  assert property (@(posedge clk) disable iff (rst) dbg_req && !dbg_ack |=> dbg_req && $stable(
      dbg_sel
  ) && $stable(
      dbg_addr
  ));

  a_dbg_drop :
  assert property (@(posedge clk) disable iff (rst) dbg_req && dbg_ack |=> !dbg_req);

  // STATISTICS WINDOW
  a_stat_hold :
  assert property (@(posedge clk) disable iff (rst) stat_req && !stat_ack |=> stat_req && $stable(
      stat_op
  ) && $stable(
      stat_index
  ) && $stable(
      stat_sel
  ));

  a_stat_drop :
  assert property (@(posedge clk) disable iff (rst) stat_req && stat_ack |=> !stat_req);

  a_stat_op :
  assert property (@(posedge clk) disable iff (rst) stat_req |-> stat_op != 2'd3);

  // DISCOVERY LOG
  a_pop_pulse :
  assert property (@(posedge clk) disable iff (rst) disc_log_pop |=> !disc_log_pop);

  a_pop_valid :
  assert property (@(posedge clk) disable iff (rst) disc_log_pop |-> $past(disc_log_valid));

  // COMMIT CHECK
  // The check owns the shadow ports: every read it issues is granted in that cycle.
  a_check_sla_gnt :
  assert property (@(posedge clk) disable iff (rst) chk_sla_rd_en |-> chk_busy && sla_sh_gnt);

  a_check_onu_gnt :
  assert property (@(posedge clk) disable iff (rst) chk_onu_rd_en |-> chk_busy && onu_sh_gnt);

  a_check_pending :
  assert property (@(posedge clk) disable iff (rst) chk_busy |-> commit_pending);

  a_ready_before_access :
  assert property (@(posedge clk) disable iff (rst) cfg_swap |-> sys_ready);

  // TABLE WINDOW ON THE SHADOW PORTS
  // The commit check shares these ports and their read pipeline, so a grant or
  // read data seen while the window waits may belong to the check.
  wire win_own_gnt = (win_state == W_SH) && !chk_busy && (win_table[0] ? onu_sh_gnt : sla_sh_gnt);
  wire [127:0] win_sh_data = win_table[0] ? {64'd0, onu_sh_rd_data} : sla_sh_rd_data;

  logic [2:0] win_own_pipe;  // window reads in flight
  always_ff @(posedge clk) begin
    if (rst) win_own_pipe <= 3'd0;
    else win_own_pipe <= {win_own_pipe[1:0], win_own_gnt && !win_write};
  end
  wire win_own_back = win_own_pipe[2];

  a_win_sh_own_gnt :
  assert property (@(posedge clk) disable iff (rst)
                   (win_state == W_SH) && !win_own_gnt |=> win_state == W_SH);

  a_win_wait_hold :
  assert property (@(posedge clk) disable iff (rst)
                   (win_state == W_SH_WAIT) && !win_own_back |=> win_state == W_SH_WAIT);

  a_win_wait_data :
  assert property (@(posedge clk) disable iff (rst)
                   (win_state == W_SH_WAIT) && !win_own_back && !tbl_write |=> $stable(
      tbl_data
  ));

  a_win_wait_load :
  assert property (@(posedge clk) disable iff (rst)
                   (win_state == W_SH_WAIT) && win_own_back |=> tbl_data == $past(
      win_sh_data
  ));


  // COVERAGE
  c_csr_swap :
  cover property (@(posedge clk) disable iff (rst) cfg_swap);
  c_csr_slverr :
  cover property (@(posedge aclk) disable iff (!aresetn)
                  (bvalid && bresp == 2'b10) || (rvalid && rresp == 2'b10));

endmodule

bind pk_csr pk_csr_chk u_pk_csr_chk (
    .clk               (clk),
    .rst               (rst),
    .aclk              (s_axil_aclk),
    .aresetn           (s_axil_aresetn),
    .awready           (s_axil_awready),
    .wready            (s_axil_wready),
    .arready           (s_axil_arready),
    .bvalid            (s_axil_bvalid),
    .bready            (s_axil_bready),
    .bresp             (s_axil_bresp),
    .rvalid            (s_axil_rvalid),
    .rready            (s_axil_rready),
    .rresp             (s_axil_rresp),
    .rdata             (s_axil_rdata),
    .hs_req            (hs_req),
    .req_write         (req_write),
    .req_addr          (req_addr),
    .req_wdata         (req_wdata),
    .sys_ready         (sys_ready),
    .tb_sf_start       (tb_sf_start),
    .cfg_swap          (cfg_swap),
    .dba_sla_rd_en     (dba_sla_rd_en),
    .rpt_sla_rd_en     (rpt_sla_rd_en),
    .rpt_sla_rd_gnt    (rpt_sla_rd_gnt),
    .sla_rd_valid_dba  (sla_rd_valid_dba),
    .sla_rd_valid_rpt  (sla_rd_valid_rpt),
    .dba_onu_rd_en     (dba_onu_rd_en),
    .range_onu_rd_en   (range_onu_rd_en),
    .range_onu_rd_gnt  (range_onu_rd_gnt),
    .onu_rd_valid_dba  (onu_rd_valid_dba),
    .onu_rd_valid_range(onu_rd_valid_range),
    .dbg_req           (dbg_req),
    .dbg_sel           (dbg_sel),
    .dbg_addr          (dbg_addr),
    .dbg_ack           (dbg_ack),
    .stat_req          (stat_req),
    .stat_op           (stat_op),
    .stat_index        (stat_index),
    .stat_sel          (stat_sel),
    .stat_ack          (stat_ack),
    .disc_log_pop      (disc_log_pop),
    .disc_log_valid    (disc_log_valid),
    .chk_busy          (chk_busy),
    .chk_sla_rd_en     (chk_sla_rd_en),
    .chk_onu_rd_en     (chk_onu_rd_en),
    .sla_sh_gnt        (u_table.sla_sh_gnt),
    .onu_sh_gnt        (u_table.onu_sh_gnt),
    .commit_pending    (commit_pending),
    .win_state         (u_table.win_state_reg),
    .win_table         (u_table.win_table_reg),
    .win_write         (u_table.win_write_reg),
    .tbl_write         (u_table.reg_wr && u_table.is_tbl_data),
    .tbl_data          (u_table.tbl_data_reg),
    .sla_sh_rd_data    (sla_sh_rd_data),
    .onu_sh_rd_data    (onu_sh_rd_data)
);

module pk_csr_check_chk #(
    parameter int BOUND = 2000
) (
    input logic        clk,
    input logic        rst,
    input logic        start,
    input logic        done,
    input logic        idle,
    input logic        onu_pass,
    input logic        sweep_busy,
    input logic        o3_v,
    input logic        o3_write,
    input logic [ 9:0] o3_first,
    input logic [ 4:0] o3_count,
    input logic        o4_v,
    input logic        map_rd_en,
    input logic [ 9:0] map_rd_addr,
    input logic        map_wr_en,
    input logic [ 9:0] map_wr_addr,
    input logic [16:0] map_wr_data,
    input logic        smap_rd_en
);

  int age;
  int longest = 0;

  always_ff @(posedge clk) begin
    if (rst) age <= 0;
    else if (start) age <= 1;
    else if (age != 0 && !done) age <= age + 1;
    else if (done) age <= 0;
    if (!rst && done && age > longest) longest <= age;
  end

  final if (longest != 0) $display("pk_csr_check: longest check %0d cycles", longest);

  // CLEARING
  // The map is only clean for a check that starts after the sweep, in idle.
  a_start_after_sweep :
  assert property (@(posedge clk) disable iff (rst) start |-> !sweep_busy && idle);

  a_sweep_alone :
  assert property (@(posedge clk) disable iff (rst) sweep_busy |-> idle);

  // The ONU pass writes back before the SLA pass reads and clears.
  a_onu_pipe_drained :
  assert property (@(posedge clk) disable iff (rst) (o3_v || o4_v) |-> onu_pass);

  // The entry at a FIRST reaches at least as far as every block written to it.
  a_map_keeps_longest :
  assert property (@(posedge clk) disable iff (rst)
                   o3_write |-> map_wr_en && map_wr_addr == o3_first && map_wr_data[16] &&
                   map_wr_data[14:10] >= o3_count);

  // Only the ONU pass reads beside a write of the same entry, and it forwards that write.
  a_map_collision :
  assert property (@(posedge clk) disable iff (rst)
                   map_rd_en && map_wr_en && map_rd_addr == map_wr_addr |-> onu_pass);

  a_walk_clears_behind :
  assert property (@(posedge clk) disable iff (rst) smap_rd_en |=> map_wr_en);

  // CYCLE BOUND
  a_check_bound :
  assert property (@(posedge clk) disable iff (rst) age <= BOUND);

  c_check_done :
  cover property (@(posedge clk) disable iff (rst) done);

endmodule

bind pk_csr_check pk_csr_check_chk u_pk_csr_check_chk (
    .clk        (clk),
    .rst        (rst),
    .start      (start),
    .done       (done),
    .idle       (state_reg == C_IDLE),
    .onu_pass   (state_reg == C_ONU),
    .sweep_busy (u_table.sweep_busy_reg),
    .o3_v       (u_table.o3_v_reg),
    .o3_write   (u_table.o3_write),
    .o3_first   (u_table.o3_first_reg),
    .o3_count   (u_table.o3_count_reg),
    .o4_v       (u_table.o4_dup_reg),
    .map_rd_en  (u_table.map_rd_en),
    .map_rd_addr(u_table.map_rd_addr),
    .map_wr_en  (u_table.map_wr_en),
    .map_wr_addr(u_table.map_wr_addr),
    .map_wr_data(u_table.map_wr_data),
    .smap_rd_en (u_table.smap_rd_en_reg)
);

bind pk_csr pk_hs_pair_chk u_pk_hs_pair_chk (
    .src_clk(s_axil_aclk),
    .src_rst(u_axil.arst),
    .start  (u_axil.u_hs_src.start),
    .ready  (u_axil.u_hs_src.ready),
    .done   (u_axil.u_hs_src.done),
    .dst_clk(clk),
    .dst_rst(rst),
    .take   (hs_take)
);
