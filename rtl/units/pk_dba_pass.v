// Allocation pipeline of the DBA passes, from the table reads to the write back.
`include "pk_defs.vh"

module pk_dba_pass (
    input  wire                     clk,
    input  wire                     rst,
    input  wire [              1:0] pass,
    input  wire                     run_init,
    input  wire [   `PK_WORD_W-1:0] cap_init,
    input  wire [`PK_REC_CNT_W-1:0] recs_init,
    input  wire [              7:0] polls_init,
    input  wire [   `PK_FR16_W-1:0] frame_n16,
    input  wire [   `PK_FR16_W-1:0] frame_t16,
    input  wire [              1:0] t_mod3,
    input  wire [              7:0] cfg_poll_period,
    input  wire [             15:0] cfg_poll_words,
    input  wire [              7:0] cfg_stale_frames,
    input  wire [  `PK_SHARE_W-1:0] share_prev,
    input  wire [  `PK_SHARE_W-1:0] share,
    input  wire                     all_open,
    input  wire                     pin_clear,
    input  wire                     pin_load_valid,
    input  wire [  `PK_ALLOC_W-1:0] pin_load_alloc,
    input  wire [  `PK_GRANT_W-1:0] pin_load_words,
    input  wire                     slot_valid,
    input  wire                     slot_end,
    input  wire                     slot_head,
    input  wire [  `PK_ALLOC_W-1:0] slot_alloc,
    input  wire [    `PK_ONU_W-1:0] slot_onu,
    input  wire [   `PK_PROF_W-1:0] slot_prof,
    input  wire [              9:0] slot_ovh,
    input  wire                     sla_rd_valid,
    input  wire [            127:0] sla_rd_data,
    input  wire [            127:0] ctx_rd_data,
    output wire                     crd_rd_en,
    output wire [  `PK_ALLOC_W-1:0] crd_rd_addr,
    input  wire [             63:0] crd_rd_data,
    output wire                     ctx_wr_en,
    output wire [  `PK_ALLOC_W-1:0] ctx_wr_addr,
    output wire [            127:0] ctx_wr_data,
    output wire                     crd_wr_en,
    output wire [  `PK_ALLOC_W-1:0] crd_wr_addr,
    output wire [             63:0] crd_wr_data,
    output wire                     gnt_valid,
    output wire [    `PK_ONU_W-1:0] gnt_onu,
    output wire [  `PK_ALLOC_W-1:0] gnt_alloc,
    output wire [  `PK_GRANT_W-1:0] gnt_words,
    output wire [   `PK_PROF_W-1:0] gnt_prof,
    output wire                     gnt_first,
    output wire                     gnt_last,
    output wire                     ev_stale,
    output wire                     cut_valid,
    output wire [    `PK_ONU_W-1:0] cut_onu,
    output wire [   `PK_WORD_W-1:0] cap_left,
    output wire [             27:0] sum_room,
    output wire [   `PK_WSUM_W-1:0] sum_weight_all,
    output wire [   `PK_WSUM_W-1:0] sum_weight_open,
    output wire [             17:0] sum_ovh,
    output wire                     idle
);

  // OUTPUT REGISTERS
  reg                   crd_rd_en_reg;
  reg [`PK_ALLOC_W-1:0] crd_rd_addr_reg;
  reg                   ev_stale_reg;

  assign crd_rd_en = crd_rd_en_reg;
  assign crd_rd_addr = crd_rd_addr_reg;
  assign ev_stale = ev_stale_reg;

  localparam integer PW = 43;  // weight x share product
  localparam integer PART_W = 39;  // nibble x share
  localparam [`PK_DEF_W-1:0] DEF_MAX = {`PK_DEF_W{1'b1}};

  wire pass1 = pass == 2'd1;
  wire pass2 = pass == 2'd2;
  wire pass3 = pass == 2'd3;

  // SLOT TAGS
  // Each stage carries: valid, end marker, head of ONU, allocation, ONU, profile, overhead.
  localparam integer META_W = 3 + `PK_ALLOC_W + `PK_ONU_W + `PK_PROF_W + 10;

  reg [META_W-1:0] q1_meta_reg, q2_meta_reg, q3_meta_reg;
  reg q2_opened_reg, q3_opened_reg;
  wire [`PK_NUM_ONU-1:0] onu_opened;  // ONU bursts that already hold a grant in this run

  always @(posedge clk) begin
    if (rst) begin
      q1_meta_reg[META_W-1] <= 1'b0;
      q2_meta_reg[META_W-1] <= 1'b0;
      q3_meta_reg[META_W-1] <= 1'b0;
      crd_rd_en_reg <= 1'b0;
    end else begin
      q1_meta_reg[META_W-1] <= slot_valid;
      q2_meta_reg[META_W-1] <= q1_meta_reg[META_W-1];
      q3_meta_reg[META_W-1] <= q2_meta_reg[META_W-1];
      crd_rd_en_reg <= slot_valid && !slot_end;
    end
  end

  always @(posedge clk) begin
    q1_meta_reg[META_W-2:0] <= {slot_end, slot_head, slot_alloc, slot_onu, slot_prof, slot_ovh};
    q2_meta_reg[META_W-2:0] <= q1_meta_reg[META_W-2:0];
    q3_meta_reg[META_W-2:0] <= q2_meta_reg[META_W-2:0];
    crd_rd_addr_reg <= slot_alloc;
    q2_opened_reg <= onu_opened[q1_meta_reg[`PK_ONU_W+`PK_PROF_W+9:`PK_PROF_W+10]];
    q3_opened_reg <= q2_opened_reg;
  end

  // STAGE R: REGISTERED READ DATA
  reg r_valid_reg, r_end_reg, r_head_reg, r_act_reg, r_opened_reg;
  reg  [ `PK_ALLOC_W-1:0] r_alloc_reg;
  reg  [   `PK_ONU_W-1:0] r_onu_reg;
  reg  [  `PK_PROF_W-1:0] r_prof_reg;
  reg  [             9:0] r_ovh_reg;
  reg  [  `PK_RATE_W-1:0] r_fixed_reg;
  reg  [  `PK_RATE_W-1:0] r_assured_reg;
  reg  [  `PK_MAXR_W-1:0] r_maxr_reg;
  reg  [`PK_WEIGHT_W-1:0] r_weight_reg;
  reg  [           127:0] r_ctx_reg;
  reg  [            63:0] r_crd_reg;

  wire                    q3_valid = q3_meta_reg[META_W-1];
  wire                    q3_end = q3_meta_reg[META_W-2];

  always @(posedge clk) begin
    if (rst) begin
      r_valid_reg <= 1'b0;
      r_act_reg   <= 1'b0;
    end else begin
      r_valid_reg <= q3_valid;
      r_act_reg   <= q3_valid && !q3_end && sla_rd_valid && sla_rd_data[`PK_SLA_EN];
    end
  end

  always @(posedge clk) begin
    {r_end_reg, r_head_reg, r_alloc_reg, r_onu_reg, r_prof_reg, r_ovh_reg} <= q3_meta_reg[META_W-2:0];
    r_opened_reg <= q3_opened_reg;
    r_fixed_reg <= sla_rd_data[`PK_SLA_FIXED];
    r_assured_reg <= sla_rd_data[`PK_SLA_ASSURED];
    r_maxr_reg <= sla_rd_data[`PK_SLA_MAXR];
    r_weight_reg <= sla_rd_data[`PK_SLA_WEIGHT];
    r_ctx_reg <= ctx_rd_data;
    r_crd_reg <= crd_rd_data;
  end

  // STAGE A: CREDIT SUMS, AGES, FIRST HALF OF THE PRODUCTS
  reg a_valid_reg, a_end_reg, a_head_reg, a_act_reg, a_opened_reg;
  reg [ `PK_ALLOC_W-1:0] a_alloc_reg;
  reg [   `PK_ONU_W-1:0] a_onu_reg;
  reg [  `PK_PROF_W-1:0] a_prof_reg;
  reg [             9:0] a_ovh_reg;
  reg [           127:0] a_ctx_reg;
  reg [            63:0] a_crd_reg;
  reg [  `PK_MAXR_W-1:0] a_maxr_reg;
  reg [`PK_WEIGHT_W-1:0] a_weight_reg;
  reg [  `PK_RATE_W-1:0] a_assured_reg;
  reg [ `PK_GRANT_W-1:0] a_tot_reg;
  reg [            15:0] a_report_age_reg;
  reg [            15:0] a_grant_age_reg;
  reg [    `PK_RATE_W:0] a_credit_sum_reg;
  reg [    `PK_MAXR_W:0] a_cap_room_reg;
  reg [PART_W-1:0] a_prev_lo_reg, a_prev_hi_reg, a_new_lo_reg, a_new_hi_reg;

  wire [`PK_HIST_W-1:0] r_hist_sel = (t_mod3 == 2'd0) ? r_ctx_reg[`PK_ACX_H0] :
                                     (t_mod3 == 2'd1) ? r_ctx_reg[`PK_ACX_H1] : r_ctx_reg[`PK_ACX_H2];
  wire [`PK_GRANT_W-1:0] r_hist_grant = r_hist_sel[`PK_GRANT_W-1:0];
  wire [`PK_RATE_W-1:0] r_fixed_credit = {
    {(`PK_RATE_W - `PK_RATE_FRAC) {1'b0}}, r_crd_reg[`PK_CRD_FIXED]
  };
  wire [`PK_RATE_W-1:0] r_credit = pass1 ? r_fixed_credit : r_crd_reg[`PK_CRD_ASSURED];
  wire [`PK_RATE_W-1:0] r_rate = pass1 ? r_fixed_reg : r_assured_reg;
  wire [PART_W-1:0] share_prev_ext = {{(PART_W - `PK_SHARE_W) {1'b0}}, share_prev};
  wire [PART_W-1:0] share_ext = {{(PART_W - `PK_SHARE_W) {1'b0}}, share};
  wire [`PK_GRANT_W-1:0] r_tot = pass1 ? {`PK_GRANT_W{1'b0}} : r_hist_grant;

  always @(posedge clk) begin
    if (rst) begin
      a_valid_reg <= 1'b0;
      a_act_reg   <= 1'b0;
    end else begin
      a_valid_reg <= r_valid_reg;
      a_act_reg   <= r_act_reg;
    end
  end

  always @(posedge clk) begin
    a_end_reg        <= r_end_reg;
    a_head_reg       <= r_head_reg;
    a_opened_reg     <= r_opened_reg;
    a_alloc_reg      <= r_alloc_reg;
    a_onu_reg        <= r_onu_reg;
    a_prof_reg       <= r_prof_reg;
    a_ovh_reg        <= r_ovh_reg;
    a_ctx_reg        <= r_ctx_reg;
    a_crd_reg        <= r_crd_reg;
    a_maxr_reg       <= r_maxr_reg;
    a_weight_reg     <= r_weight_reg;
    a_assured_reg    <= r_assured_reg;
    a_tot_reg        <= r_tot;
    a_cap_room_reg   <= {1'b0, r_maxr_reg} - {1'b0, r_tot};
    a_report_age_reg <= frame_n16 - r_ctx_reg[`PK_ACX_LRF];
    a_grant_age_reg  <= frame_t16 - r_ctx_reg[`PK_ACX_LGF];
    a_credit_sum_reg <= {1'b0, r_credit} + {1'b0, r_rate};
    a_prev_lo_reg    <= share_prev_ext * r_weight_reg[3:0];
    a_prev_hi_reg    <= share_prev_ext * r_weight_reg[7:4];
    a_new_lo_reg     <= share_ext * r_weight_reg[3:0];
    a_new_hi_reg     <= share_ext * r_weight_reg[7:4];
  end

  // STAGE B: WANT CANDIDATES, STALENESS, ROOM, PRODUCTS
  reg b_valid_reg, b_end_reg, b_head_reg, b_act_reg, b_opened_reg;
  reg [`PK_ALLOC_W-1:0] b_alloc_reg;
  reg [`PK_ONU_W-1:0] b_onu_reg;
  reg [`PK_PROF_W-1:0] b_prof_reg;
  reg [9:0] b_ovh_reg;
  reg [127:0] b_ctx_reg;
  reg [63:0] b_crd_reg;
  reg [`PK_MAXR_W-1:0] b_maxr_reg;
  reg [`PK_WEIGHT_W-1:0] b_weight_reg;
  reg [`PK_RATE_W-1:0] b_assured_reg;
  reg [`PK_GRANT_W-1:0] b_tot_reg;
  reg [`PK_RATE_W:0] b_credit_sum_reg;
  reg b_stale_reg;
  reg b_due_reg;
  reg [18:0] b_want_reg;
  reg [18:0] b_want_poll_reg;
  reg [`PK_GRANT_W-1:0] b_room_reg;
  reg [PW-1:0] b_prod_prev_reg;
  reg [PW-1:0] b_prod_new_reg;

  wire [`PK_EST_W-1:0] a_est = a_ctx_reg[`PK_ACX_EST];
  wire [17:0] a_whole = a_credit_sum_reg[`PK_RATE_W:`PK_RATE_FRAC];
  wire [`PK_GRANT_W-1:0] a_cap_room_pos = a_cap_room_reg[`PK_MAXR_W] ? {`PK_GRANT_W{1'b0}}
                                                                 : a_cap_room_reg[`PK_GRANT_W-1:0];

  always @(posedge clk) begin
    if (rst) begin
      b_valid_reg <= 1'b0;
      b_act_reg   <= 1'b0;
    end else begin
      b_valid_reg <= a_valid_reg;
      b_act_reg   <= a_act_reg;
    end
  end

  always @(posedge clk) begin
    b_end_reg        <= a_end_reg;
    b_head_reg       <= a_head_reg;
    b_opened_reg     <= a_opened_reg;
    b_alloc_reg      <= a_alloc_reg;
    b_onu_reg        <= a_onu_reg;
    b_prof_reg       <= a_prof_reg;
    b_ovh_reg        <= a_ovh_reg;
    b_ctx_reg        <= a_ctx_reg;
    b_crd_reg        <= a_crd_reg;
    b_maxr_reg       <= a_maxr_reg;
    b_weight_reg     <= a_weight_reg;
    b_assured_reg    <= a_assured_reg;
    b_tot_reg        <= a_tot_reg;
    b_credit_sum_reg <= a_credit_sum_reg;
    b_stale_reg      <= (cfg_stale_frames != 8'd0) && (a_report_age_reg > {8'd0, cfg_stale_frames});
    b_due_reg        <= (cfg_poll_period != 8'd0) && (a_grant_age_reg >= {8'd0, cfg_poll_period});
    b_want_poll_reg  <= {1'b0, a_whole} + {3'b000, cfg_poll_words};
    if (pass2 && ({6'd0, a_whole} > a_est)) begin
      b_want_reg <= a_est[18:0];
    end else begin
      b_want_reg <= {1'b0, a_whole};
    end
    b_room_reg      <= ({7'd0, a_cap_room_pos} > a_est) ? a_est[`PK_GRANT_W-1:0] : a_cap_room_pos;
    b_prod_prev_reg <= {4'd0, a_prev_lo_reg} + {a_prev_hi_reg, 4'd0};
    b_prod_new_reg  <= {4'd0, a_new_lo_reg} + {a_new_hi_reg, 4'd0};
  end

  // PINNED GRANTS
  // Pass 1 looks up from stage R for the estimate in stage B, and pass 3 from
  // stage E for the history in stage F. The passes never overlap, so one
  // lookup serves both and its result is read only by the pass that asked.
  wire [`PK_GRANT_W-1:0] pin_words;

  // STAGE C: STALE ESTIMATE, SURPLUS CLASS, DEFICIT SUM
  reg c_valid_reg, c_end_reg, c_head_reg, c_act_reg, c_opened_reg;
  reg  [ `PK_ALLOC_W-1:0] c_alloc_reg;
  reg  [   `PK_ONU_W-1:0] c_onu_reg;
  reg  [  `PK_PROF_W-1:0] c_prof_reg;
  reg  [             9:0] c_ovh_reg;
  reg  [           127:0] c_ctx_reg;
  reg  [            63:0] c_crd_reg;
  reg  [  `PK_MAXR_W-1:0] c_maxr_reg;
  reg  [`PK_WEIGHT_W-1:0] c_weight_reg;
  reg  [  `PK_RATE_W-1:0] c_assured_reg;
  reg  [ `PK_GRANT_W-1:0] c_tot_reg;
  reg  [    `PK_RATE_W:0] c_credit_sum_reg;
  reg                     c_due_reg;
  reg  [            18:0] c_want_reg;
  reg  [            18:0] c_want_poll_reg;
  reg  [ `PK_GRANT_W-1:0] c_room_reg;
  reg  [          PW-1:0] c_prod_prev_reg;
  reg                     c_classified_reg;
  reg                     c_limited_reg;
  reg  [            33:0] c_deficit_sum_reg;

  wire                    b_limited = {8'd0, b_room_reg, 18'd0} < b_prod_prev_reg;
  wire [     `PK_EST_W:0] b_est_pinned = {1'b0, b_ctx_reg[`PK_ACX_EST]} - {8'd0, pin_words};

  always @(posedge clk) begin
    if (rst) begin
      c_valid_reg  <= 1'b0;
      c_act_reg    <= 1'b0;
      ev_stale_reg <= 1'b0;
    end else begin
      c_valid_reg <= b_valid_reg;
      c_act_reg <= b_act_reg;
      ev_stale_reg <= b_act_reg && pass1 && b_stale_reg && (b_ctx_reg[`PK_ACX_EST] != {`PK_EST_W{1'b0}});
    end
  end

  always @(posedge clk) begin
    c_end_reg    <= b_end_reg;
    c_head_reg   <= b_head_reg;
    c_opened_reg <= b_opened_reg;
    c_alloc_reg  <= b_alloc_reg;
    c_onu_reg    <= b_onu_reg;
    c_prof_reg   <= b_prof_reg;
    c_ovh_reg    <= b_ovh_reg;
    c_ctx_reg    <= b_ctx_reg;
    if (pass1 && b_stale_reg) begin
      c_ctx_reg[`PK_ACX_EST] <= {`PK_EST_W{1'b0}};
    end else if (pass1) begin
      c_ctx_reg[`PK_ACX_EST] <= b_est_pinned[`PK_EST_W] ? {`PK_EST_W{1'b0}} : b_est_pinned[`PK_EST_W-1:0];
    end
    c_crd_reg <= b_crd_reg;
    c_maxr_reg <= b_maxr_reg;
    c_weight_reg <= b_weight_reg;
    c_assured_reg <= b_assured_reg;
    c_tot_reg <= b_tot_reg;
    c_credit_sum_reg <= b_credit_sum_reg;
    c_due_reg <= b_due_reg;
    c_want_reg <= b_want_reg;
    c_want_poll_reg <= b_want_poll_reg;
    c_room_reg <= b_room_reg;
    c_prod_prev_reg <= b_prod_prev_reg;
    c_classified_reg  <= (b_room_reg != {`PK_GRANT_W{1'b0}}) && (b_weight_reg != {`PK_WEIGHT_W{1'b0}});
    c_limited_reg <= b_limited && !all_open;
    c_deficit_sum_reg <= {9'd0, b_crd_reg[`PK_CRD_DEFICIT]} + {1'b0, b_prod_new_reg[PW-1:10]};
  end

  // STAGE D: SURPLUS WANT
  reg d_valid_reg, d_end_reg, d_head_reg, d_act_reg, d_opened_reg;
  reg [`PK_ALLOC_W-1:0] d_alloc_reg;
  reg [`PK_ONU_W-1:0] d_onu_reg;
  reg [`PK_PROF_W-1:0] d_prof_reg;
  reg [9:0] d_ovh_reg;
  reg [127:0] d_ctx_reg;
  reg [63:0] d_crd_reg;
  reg [`PK_MAXR_W-1:0] d_maxr_reg;
  reg [`PK_WEIGHT_W-1:0] d_weight_reg;
  reg [`PK_RATE_W-1:0] d_assured_reg;
  reg [`PK_GRANT_W-1:0] d_tot_reg;
  reg [`PK_RATE_W:0] d_credit_sum_reg;
  reg d_due_reg;
  reg [18:0] d_want_reg;
  reg [18:0] d_want_poll_reg;
  reg [PW-1:0] d_prod_prev_reg;
  reg d_open_reg;
  reg [`PK_DEF_W-1:0] d_deficit_reg;

  wire c_deficit_over = c_deficit_sum_reg[33:`PK_DEF_W] != 9'd0;
  wire [`PK_DEF_W-1:0] c_deficit_sat = c_deficit_over ? DEF_MAX : c_deficit_sum_reg[`PK_DEF_W-1:0];
  wire [`PK_GRANT_W-1:0] c_deficit_words = c_deficit_sat[`PK_DEF_W-1:`PK_DEF_FRAC];

  always @(posedge clk) begin
    if (rst) begin
      d_valid_reg <= 1'b0;
      d_act_reg   <= 1'b0;
    end else begin
      d_valid_reg <= c_valid_reg;
      d_act_reg   <= c_act_reg;
    end
  end

  always @(posedge clk) begin
    d_end_reg        <= c_end_reg;
    d_head_reg       <= c_head_reg;
    d_opened_reg     <= c_opened_reg;
    d_alloc_reg      <= c_alloc_reg;
    d_onu_reg        <= c_onu_reg;
    d_prof_reg       <= c_prof_reg;
    d_ovh_reg        <= c_ovh_reg;
    d_ctx_reg        <= c_ctx_reg;
    d_crd_reg        <= c_crd_reg;
    d_maxr_reg       <= c_maxr_reg;
    d_weight_reg     <= c_weight_reg;
    d_assured_reg    <= c_assured_reg;
    d_tot_reg        <= c_tot_reg;
    d_credit_sum_reg <= c_credit_sum_reg;
    d_due_reg        <= c_due_reg;
    d_want_poll_reg  <= c_want_poll_reg;
    d_prod_prev_reg  <= c_prod_prev_reg;
    d_open_reg       <= c_classified_reg && !c_limited_reg;
    d_deficit_reg    <= c_deficit_sat;
    if (!pass3) begin
      d_want_reg <= c_want_reg;
    end else if (!c_classified_reg) begin
      d_want_reg <= 19'd0;
    end else if (c_limited_reg || (c_deficit_words > c_room_reg)) begin
      d_want_reg <= {2'b00, c_room_reg};
    end else begin
      d_want_reg <= {2'b00, c_deficit_words};
    end
  end

  // STAGE E: WANT PLUS OVERHEAD
  reg e_valid_reg, e_end_reg, e_head_reg, e_act_reg, e_opened_reg;
  reg [ `PK_ALLOC_W-1:0] e_alloc_reg;
  reg [   `PK_ONU_W-1:0] e_onu_reg;
  reg [  `PK_PROF_W-1:0] e_prof_reg;
  reg [             9:0] e_ovh_reg;
  reg [           127:0] e_ctx_reg;
  reg [            63:0] e_crd_reg;
  reg [  `PK_MAXR_W-1:0] e_maxr_reg;
  reg [`PK_WEIGHT_W-1:0] e_weight_reg;
  reg [  `PK_RATE_W-1:0] e_assured_reg;
  reg [ `PK_GRANT_W-1:0] e_tot_reg;
  reg [    `PK_RATE_W:0] e_credit_sum_reg;
  reg                    e_due_reg;
  reg [            18:0] e_want_reg;
  reg [            18:0] e_want_poll_reg;
  reg [            19:0] e_want_ovh_reg;
  reg [            19:0] e_want_poll_ovh_reg;
  reg                    e_want_zero_reg;
  reg                    e_rec_need_reg;
  reg [          PW-1:0] e_prod_prev_reg;
  reg                    e_open_reg;
  reg [   `PK_DEF_W-1:0] e_deficit_reg;

  always @(posedge clk) begin
    if (rst) begin
      e_valid_reg <= 1'b0;
      e_act_reg   <= 1'b0;
    end else begin
      e_valid_reg <= d_valid_reg;
      e_act_reg   <= d_act_reg;
    end
  end

  always @(posedge clk) begin
    e_end_reg           <= d_end_reg;
    e_head_reg          <= d_head_reg;
    e_opened_reg        <= d_opened_reg;
    e_alloc_reg         <= d_alloc_reg;
    e_onu_reg           <= d_onu_reg;
    e_prof_reg          <= d_prof_reg;
    e_ovh_reg           <= d_ovh_reg;
    e_ctx_reg           <= d_ctx_reg;
    e_crd_reg           <= d_crd_reg;
    e_maxr_reg          <= d_maxr_reg;
    e_weight_reg        <= d_weight_reg;
    e_assured_reg       <= d_assured_reg;
    e_tot_reg           <= d_tot_reg;
    e_credit_sum_reg    <= d_credit_sum_reg;
    e_due_reg           <= d_due_reg && pass1;
    e_want_reg          <= d_want_reg;
    e_want_poll_reg     <= d_want_poll_reg;
    e_want_ovh_reg      <= {1'b0, d_want_reg} + {10'd0, d_ovh_reg};
    e_want_poll_ovh_reg <= {1'b0, d_want_poll_reg} + {10'd0, d_ovh_reg};
    e_want_zero_reg     <= d_want_reg == 19'd0;
    e_rec_need_reg      <= d_tot_reg == {`PK_GRANT_W{1'b0}};
    e_prod_prev_reg     <= d_prod_prev_reg;
    e_open_reg          <= d_open_reg;
    e_deficit_reg       <= d_deficit_reg;
  end

  wire [`PK_ALLOC_W-1:0] pin_alloc = pass3 ? e_alloc_reg : r_alloc_reg;

  pk_dba_pin u_pin (
      .clk(clk),
      .rst(rst),
      .clear(pin_clear),
      .load_valid(pin_load_valid),
      .load_alloc(pin_load_alloc),
      .load_words(pin_load_words),
      .lookup_alloc(pin_alloc),
      .lookup_words(pin_words)
  );

  // TAKE AND WRITE BACK
  wire take_busy;

  pk_dba_take #(
      .PW(PW)
  ) u_take (
      .clk            (clk),
      .rst            (rst),
      .pass           (pass),
      .run_init       (run_init),
      .cap_init       (cap_init),
      .recs_init      (recs_init),
      .polls_init     (polls_init),
      .frame_t16      (frame_t16),
      .t_mod3         (t_mod3),
      .pin_words      (pin_words),
      .e_valid        (e_valid_reg),
      .e_end          (e_end_reg),
      .e_head         (e_head_reg),
      .e_act          (e_act_reg),
      .e_opened       (e_opened_reg),
      .e_alloc        (e_alloc_reg),
      .e_onu          (e_onu_reg),
      .e_prof         (e_prof_reg),
      .e_ovh          (e_ovh_reg),
      .e_ctx          (e_ctx_reg),
      .e_crd          (e_crd_reg),
      .e_maxr         (e_maxr_reg),
      .e_weight       (e_weight_reg),
      .e_assured      (e_assured_reg),
      .e_tot          (e_tot_reg),
      .e_credit_sum   (e_credit_sum_reg),
      .e_due          (e_due_reg),
      .e_want         (e_want_reg),
      .e_want_poll    (e_want_poll_reg),
      .e_want_ovh     (e_want_ovh_reg),
      .e_want_poll_ovh(e_want_poll_ovh_reg),
      .e_want_zero    (e_want_zero_reg),
      .e_rec_need     (e_rec_need_reg),
      .e_prod_prev    (e_prod_prev_reg),
      .e_open         (e_open_reg),
      .e_deficit      (e_deficit_reg),
      .onu_opened     (onu_opened),
      .ctx_wr_en      (ctx_wr_en),
      .ctx_wr_addr    (ctx_wr_addr),
      .ctx_wr_data    (ctx_wr_data),
      .crd_wr_en      (crd_wr_en),
      .crd_wr_addr    (crd_wr_addr),
      .crd_wr_data    (crd_wr_data),
      .gnt_valid      (gnt_valid),
      .gnt_onu        (gnt_onu),
      .gnt_alloc      (gnt_alloc),
      .gnt_words      (gnt_words),
      .gnt_prof       (gnt_prof),
      .gnt_first      (gnt_first),
      .gnt_last       (gnt_last),
      .cut_valid      (cut_valid),
      .cut_onu        (cut_onu),
      .cap_left       (cap_left),
      .sum_room       (sum_room),
      .sum_weight_all (sum_weight_all),
      .sum_weight_open(sum_weight_open),
      .sum_ovh        (sum_ovh),
      .busy           (take_busy)
  );

  wire unused_bits = &{1'b0, sla_rd_data[126:96], sla_rd_data[87:81], sla_rd_data[63:55],
                       sla_rd_data[31:23], b_prod_new_reg[9:0], r_hist_sel[`PK_HIST_W-1:`PK_GRANT_W]};

  assign idle = !(slot_valid || q1_meta_reg[META_W-1] || q2_meta_reg[META_W-1] || q3_meta_reg[META_W-1] ||
                  r_valid_reg || a_valid_reg || b_valid_reg || c_valid_reg || d_valid_reg || e_valid_reg ||
                  take_busy);

endmodule
