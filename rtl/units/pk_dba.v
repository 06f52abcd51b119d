// Three DBA passes over the allocations with the share divider, credits and rotation.
`include "pk_defs.vh"

module pk_dba (
    input wire clk,
    input wire rst,
    output wire dba_init_done,
    input wire [`PK_FRAME_W-1:0] tb_frame,
    input wire tb_cutoff,
    input wire [1:0] tb_mod3,
    input wire tb_slip,
    input wire run_start,
    input wire [255:0] cfg_profiles,
    input wire [9:0] cfg_ovh_max,
    input wire [7:0] cfg_poll_period,
    input wire [15:0] cfg_poll_words,
    input wire [7:0] cfg_poll_limit,
    input wire [7:0] cfg_stale_frames,
    input wire [`PK_NUM_ONU-1:0] grant_en,
    output wire sla_rd_en,
    output wire [`PK_ALLOC_W-1:0] sla_rd_addr,
    input wire sla_rd_valid,
    input wire [127:0] sla_rd_data,
    output wire onu_rd_en,
    output wire [`PK_ONU_W-1:0] onu_rd_addr,
    input wire onu_rd_valid,
    input wire [63:0] onu_rd_data,
    output wire ctx_active,
    output wire ctx_gap,
    output wire ctx_rd_en,
    output wire [`PK_ALLOC_W-1:0] ctx_rd_addr,
    input wire [127:0] ctx_rd_data,
    output wire ctx_wr_en,
    output wire [`PK_ALLOC_W-1:0] ctx_wr_addr,
    output wire [127:0] ctx_wr_data,
    input wire cap_valid,
    input wire [`PK_WORD_W-1:0] cap_free_words,
    input wire [5:0] cap_obstacles,
    input wire [5:0] cap_pinned,
    input wire pin_kept_valid,
    input wire [`PK_ALLOC_W-1:0] pin_kept_alloc,
    input wire [`PK_GRANT_W-1:0] pin_kept_words,
    output wire gnt_valid,
    output wire [`PK_ONU_W-1:0] gnt_onu,
    output wire [`PK_ALLOC_W-1:0] gnt_alloc,
    output wire [`PK_GRANT_W-1:0] gnt_words,
    output wire [`PK_PROF_W-1:0] gnt_prof,
    output wire gnt_first,
    output wire gnt_last,
    output wire dba_busy,
    output wire dba_done,
    output wire ev_stale,
    output wire ev_cut
);

  localparam [3:0] ST_CLEAR = 4'd0;
  localparam [3:0] ST_IDLE = 4'd1;
  localparam [3:0] ST_CAP = 4'd2;
  localparam [3:0] ST_OBSTACLE = 4'd3;
  localparam [3:0] ST_INIT = 4'd4;
  localparam [3:0] ST_START = 4'd5;
  localparam [3:0] ST_SWEEP = 4'd6;
  localparam [3:0] ST_GAP = 4'd7;
  localparam [3:0] ST_SHARE_SUM = 4'd8;
  localparam [3:0] ST_SHARE_BASE = 4'd9;
  localparam [3:0] ST_SHARE_OVH = 4'd10;
  localparam [3:0] ST_SHARE_NUM = 4'd11;
  localparam [3:0] ST_DIVIDE = 4'd12;
  localparam [3:0] ST_FINISH = 4'd13;

  localparam [2:0] GAP_LAST = 3'd3;

  reg [           3:0] state_reg;
  reg [           3:0] state_next;

  // RUN FRAME
  reg [`PK_FR16_W-1:0] frame_n16_reg;
  reg [`PK_FR16_W-1:0] frame_t16_reg;
  reg [           1:0] t_mod3_reg;

  always @(posedge clk) begin
    if (rst) begin
      frame_n16_reg <= {`PK_FR16_W{1'b0}};
      frame_t16_reg <= 16'd2;
      t_mod3_reg    <= 2'd2;
    end else if (tb_cutoff) begin
      frame_n16_reg <= tb_frame[`PK_FR16_W-1:0];
      frame_t16_reg <= tb_frame[`PK_FR16_W-1:0] + 16'd2;
      t_mod3_reg    <= (tb_mod3 == 2'd0) ? 2'd2 : (tb_mod3 == 2'd1) ? 2'd0 : 2'd1;
    end
  end

  // PROFILE OVERHEADS
  reg [4*10-1:0] ovh_table_reg;

  integer p;
  always @(posedge clk) begin
    for (p = 0; p < `PK_NUM_PROFILE; p = p + 1) begin
      ovh_table_reg[p*10+:10] <= {2'b00, cfg_profiles[p*`PK_PRF_W+0+:8]} +
                                 {2'b00, cfg_profiles[p*`PK_PRF_W+8+:8]} +
                                 {2'b00, cfg_profiles[p*`PK_PRF_W+16+:8]};
    end
  end

  // CREDIT RAM
  reg  [`PK_ALLOC_W-1:0] clear_addr_reg;
  reg                    init_done_reg;
  wire                   crd_rd_en;
  wire [`PK_ALLOC_W-1:0] crd_rd_addr;
  wire [           63:0] crd_rd_data;
  wire                   pass_crd_wr_en;
  wire [`PK_ALLOC_W-1:0] pass_crd_wr_addr;
  wire [           63:0] pass_crd_wr_data;
  wire                   clearing = state_reg == ST_CLEAR;

  pk_ram_1r1w #(
      .DEPTH(`PK_NUM_ALLOC),
      .WIDTH(64)
  ) u_credit_ram (
      .clk(clk),
      .wr_en(clearing || pass_crd_wr_en),
      .wr_addr(clearing ? clear_addr_reg : pass_crd_wr_addr),
      .wr_data(clearing ? 64'd0 : pass_crd_wr_data),
      .rd_en(crd_rd_en),
      .rd_addr(crd_rd_addr),
      .rd_data(crd_rd_data)
  );

  always @(posedge clk) begin
    if (rst) begin
      clear_addr_reg <= {`PK_ALLOC_W{1'b0}};
      init_done_reg  <= 1'b0;
    end else if (clearing) begin
      clear_addr_reg <= clear_addr_reg + 1'b1;
      init_done_reg  <= clear_addr_reg == {`PK_ALLOC_W{1'b1}};
    end
  end

  assign dba_init_done = init_done_reg;

  // RUN STATE
  reg [1:0] pass_reg;
  reg [`PK_ONU_W-1:0] rot_reg;
  reg [18:0] cap_acc_reg;
  reg [5:0] obstacles_reg;
  reg [2:0] step_reg;
  reg [`PK_REC_CNT_W-1:0] recs_init_reg;
  reg [2:0] gap_count_reg;
  reg cut_any_reg;
  reg [`PK_ONU_W-1:0] cut_pos_reg;
  reg [`PK_ONU_W-1:0] cut_first_reg;
  reg [`PK_SHARE_W-1:0] share_prev_reg;
  reg [`PK_SHARE_W-1:0] share_reg;
  reg all_open_reg;
  reg [27:0] claim_reg;
  reg [`PK_WORD_W-1:0] base_reg;
  reg [`PK_WSUM_W-1:0] weight_reg;
  reg [`PK_WORD_W-1:0] ovh_eff_reg;
  reg [`PK_WORD_W-1:0] numer_reg;
  reg div_start_reg;
  reg done_reg;
  reg cut_event_reg;
  reg gap_reg;

  wire sweep_start = state_reg == ST_START;
  wire sweep_done;
  wire pass_idle;
  wire div_done;
  wire [`PK_SHARE_W-1:0] div_quot;
  wire cut_valid;
  wire [`PK_ONU_W-1:0] cut_onu;
  wire [`PK_WORD_W-1:0] cap_left;
  wire [27:0] sum_room;
  wire [`PK_WSUM_W-1:0] sum_weight_all;
  wire [`PK_WSUM_W-1:0] sum_weight_open;
  wire [17:0] sum_ovh;
  wire [`PK_ONU_W-1:0] cut_pos = cut_onu - rot_reg;
  wire [`PK_WORD_W-1:0]   cap_init = cap_acc_reg[18] ? {`PK_WORD_W{1'b0}}
                                                     : cap_acc_reg[`PK_WORD_W-1:0];
  wire [`PK_WORD_W-1:0] half_base = {1'b0, base_reg[`PK_WORD_W-1:1]};
  wire pass_end = sweep_done && pass_idle;

  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      ST_CLEAR: if (clear_addr_reg == {`PK_ALLOC_W{1'b1}}) state_next = ST_IDLE;
      ST_IDLE: if (run_start) state_next = ST_CAP;
      ST_CAP: if (cap_valid) state_next = ST_OBSTACLE;
      ST_OBSTACLE: if (step_reg == 3'd5) state_next = ST_INIT;
      ST_INIT: state_next = ST_START;
      ST_START: state_next = ST_SWEEP;
      ST_SWEEP: begin
        if (pass_end) begin
          if (pass_reg == 2'd3) state_next = ST_FINISH;
          else if (pass_reg == 2'd2) state_next = ST_SHARE_SUM;
          else state_next = ST_GAP;
        end
      end
      ST_GAP: if (gap_count_reg == 3'd0) state_next = ST_START;
      ST_SHARE_SUM: state_next = ST_SHARE_BASE;
      ST_SHARE_BASE: state_next = ST_SHARE_OVH;
      ST_SHARE_OVH: state_next = ST_SHARE_NUM;
      ST_SHARE_NUM: state_next = (weight_reg == {`PK_WSUM_W{1'b0}}) ? ST_START : ST_DIVIDE;
      ST_DIVIDE: if (div_done) state_next = ST_START;
      ST_FINISH: state_next = ST_IDLE;
      default: state_next = ST_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (rst) begin
      state_reg      <= ST_CLEAR;
      pass_reg       <= 2'd0;
      rot_reg        <= {`PK_ONU_W{1'b0}};
      share_prev_reg <= {`PK_SHARE_W{1'b0}};
      share_reg      <= {`PK_SHARE_W{1'b0}};
      all_open_reg   <= 1'b0;
      cut_any_reg    <= 1'b0;
      div_start_reg  <= 1'b0;
      done_reg       <= 1'b0;
      cut_event_reg  <= 1'b0;
      gap_reg        <= 1'b0;
      gap_count_reg  <= 3'd0;
      step_reg       <= 3'd0;
    end else begin
      state_reg <= state_next;
      div_start_reg <= 1'b0;
      done_reg <= 1'b0;
      cut_event_reg <= 1'b0;
      gap_reg       <= (state_next == ST_GAP) || (state_next == ST_SHARE_SUM) ||
                       (state_next == ST_SHARE_BASE) || (state_next == ST_SHARE_OVH) ||
                       (state_next == ST_SHARE_NUM) || (state_next == ST_DIVIDE);

      // run start
      if (state_reg == ST_IDLE) begin
        cut_any_reg <= 1'b0;
        pass_reg    <= 2'd0;
      end

      // capacity less the split reserve of every obstacle
      if (state_reg == ST_CAP) begin
        step_reg <= 3'd0;
      end
      if (state_reg == ST_OBSTACLE) begin
        step_reg <= step_reg + 3'd1;
      end

      // passes
      if (state_reg == ST_START) begin
        pass_reg <= pass_reg + 2'd1;
      end
      if ((state_reg == ST_SWEEP) && pass_end) begin
        gap_count_reg <= GAP_LAST;
      end else if (state_reg == ST_GAP) begin
        gap_count_reg <= gap_count_reg - 3'd1;
      end

      // first cut in sweep order over all passes
      if (cut_valid && (!cut_any_reg || (cut_pos < cut_pos_reg))) begin
        cut_any_reg   <= 1'b1;
        cut_pos_reg   <= cut_pos;
        cut_first_reg <= cut_onu;
      end

      // share
      if (state_reg == ST_SHARE_BASE) begin
        all_open_reg <= claim_reg > {11'd0, cap_left};
      end
      if (state_reg == ST_SHARE_NUM) begin
        div_start_reg <= weight_reg != {`PK_WSUM_W{1'b0}};
        if (weight_reg == {`PK_WSUM_W{1'b0}}) share_reg <= {`PK_SHARE_W{1'b0}};
      end
      if ((state_reg == ST_DIVIDE) && div_done) begin
        share_reg <= div_quot;
      end

      // end of run
      if (state_reg == ST_FINISH) begin
        rot_reg        <= cut_any_reg ? cut_first_reg : rot_reg + 1'b1;
        share_prev_reg <= share_reg;
        all_open_reg   <= 1'b0;
        done_reg       <= 1'b1;
        cut_event_reg  <= cut_any_reg;
      end
    end
  end

  // CAPACITY AND SHARE DATAPATH
  always @(posedge clk) begin
    if (state_reg == ST_CAP) begin
      cap_acc_reg   <= {2'b00, cap_free_words};
      obstacles_reg <= cap_obstacles;
      recs_init_reg <= 10'd512 - {4'd0, cap_pinned} - {4'd0, cap_obstacles};
    end else if (state_reg == ST_OBSTACLE) begin
      if (obstacles_reg[0]) begin
        cap_acc_reg <= cap_acc_reg - ({9'd0, cfg_ovh_max} << step_reg);
      end
      obstacles_reg <= {1'b0, obstacles_reg[5:1]};
    end
    claim_reg <= sum_room + {10'd0, sum_ovh};
    if (state_reg == ST_SHARE_BASE) begin
      base_reg <= (claim_reg > {11'd0, cap_left}) ? cap_left : cap_left - sum_room[`PK_WORD_W-1:0];
      weight_reg <= (claim_reg > {11'd0, cap_left}) ? sum_weight_all : sum_weight_open;
    end
    if (state_reg == ST_SHARE_OVH) begin
      ovh_eff_reg <= ({1'b0, half_base} < sum_ovh) ? half_base : sum_ovh[`PK_WORD_W-1:0];
    end
    if (state_reg == ST_SHARE_NUM) begin
      numer_reg <= base_reg - ovh_eff_reg;
    end
  end

  pk_dba_div u_div (
      .clk  (clk),
      .rst  (rst),
      .start(div_start_reg),
      .numer(numer_reg),
      .denom(weight_reg),
      .done (div_done),
      .quot (div_quot)
  );

  // SWEEP AND PASS PIPELINE
  wire                   slot_valid;
  wire                   slot_end;
  wire                   slot_head;
  wire [`PK_ALLOC_W-1:0] slot_alloc;
  wire [  `PK_ONU_W-1:0] slot_onu;
  wire [ `PK_PROF_W-1:0] slot_prof;
  wire [            9:0] slot_ovh;

  pk_dba_sweep u_sweep (
      .clk(clk),
      .rst(rst),
      .start(sweep_start),
      .rot(rot_reg),
      .grant_en(grant_en),
      .ovh_table(ovh_table_reg),
      .onu_rd_en(onu_rd_en),
      .onu_rd_addr(onu_rd_addr),
      .onu_rd_valid(onu_rd_valid),
      .onu_rd_data(onu_rd_data),
      .slot_valid(slot_valid),
      .slot_end(slot_end),
      .slot_head(slot_head),
      .slot_alloc(slot_alloc),
      .slot_onu(slot_onu),
      .slot_prof(slot_prof),
      .slot_ovh(slot_ovh),
      .done(sweep_done)
  );

  assign sla_rd_en   = slot_valid && !slot_end;
  assign sla_rd_addr = slot_alloc;
  assign ctx_rd_en   = slot_valid && !slot_end;
  assign ctx_rd_addr = slot_alloc;

  pk_dba_pass u_pass (
      .clk(clk),
      .rst(rst),
      .pass(pass_reg),
      .run_init(state_reg == ST_INIT),
      .cap_init(cap_init),
      .recs_init(recs_init_reg),
      .polls_init(cfg_poll_limit),
      .frame_n16(frame_n16_reg),
      .frame_t16(frame_t16_reg),
      .t_mod3(t_mod3_reg),
      .cfg_poll_period(cfg_poll_period),
      .cfg_poll_words(cfg_poll_words),
      .cfg_stale_frames(cfg_stale_frames),
      .share_prev(share_prev_reg),
      .share(share_reg),
      .all_open(all_open_reg),
      .pin_clear(run_start),
      .pin_load_valid(pin_kept_valid),
      .pin_load_alloc(pin_kept_alloc),
      .pin_load_words(pin_kept_words),
      .slot_valid(slot_valid),
      .slot_end(slot_end),
      .slot_head(slot_head),
      .slot_alloc(slot_alloc),
      .slot_onu(slot_onu),
      .slot_prof(slot_prof),
      .slot_ovh(slot_ovh),
      .sla_rd_valid(sla_rd_valid),
      .sla_rd_data(sla_rd_data),
      .ctx_rd_data(ctx_rd_data),
      .crd_rd_en(crd_rd_en),
      .crd_rd_addr(crd_rd_addr),
      .crd_rd_data(crd_rd_data),
      .ctx_wr_en(ctx_wr_en),
      .ctx_wr_addr(ctx_wr_addr),
      .ctx_wr_data(ctx_wr_data),
      .crd_wr_en(pass_crd_wr_en),
      .crd_wr_addr(pass_crd_wr_addr),
      .crd_wr_data(pass_crd_wr_data),
      .gnt_valid(gnt_valid),
      .gnt_onu(gnt_onu),
      .gnt_alloc(gnt_alloc),
      .gnt_words(gnt_words),
      .gnt_prof(gnt_prof),
      .gnt_first(gnt_first),
      .gnt_last(gnt_last),
      .ev_stale(ev_stale),
      .cut_valid(cut_valid),
      .cut_onu(cut_onu),
      .cap_left(cap_left),
      .sum_room(sum_room),
      .sum_weight_all(sum_weight_all),
      .sum_weight_open(sum_weight_open),
      .sum_ovh(sum_ovh),
      .idle(pass_idle)
  );

  assign ctx_active = (state_reg != ST_CLEAR) && (state_reg != ST_IDLE);
  assign ctx_gap = gap_reg;
  assign dba_busy = ctx_active;
  assign dba_done = done_reg;
  assign ev_cut = cut_event_reg;

  // The run goes on through a slip, because pk_map discards the frames planned before it.
  wire unused_inputs = &{1'b0, tb_slip, tb_frame[`PK_FRAME_W-1:`PK_FR16_W]};

endmodule
