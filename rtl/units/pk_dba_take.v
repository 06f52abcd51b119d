// Take loop, write back, grant beats and pass 2 sums of the DBA pass pipeline.
`include "pk_defs.vh"

module pk_dba_take #(
    parameter integer PW = 43  // weight x share product
) (
    input  wire                     clk,
    input  wire                     rst,
    input  wire [              1:0] pass,
    input  wire                     run_init,
    input  wire [   `PK_WORD_W-1:0] cap_init,
    input  wire [`PK_REC_CNT_W-1:0] recs_init,
    input  wire [              7:0] polls_init,
    input  wire [   `PK_FR16_W-1:0] frame_t16,
    input  wire [              1:0] t_mod3,
    input  wire [  `PK_GRANT_W-1:0] pin_words,
    input  wire                     e_valid,
    input  wire                     e_end,
    input  wire                     e_head,
    input  wire                     e_act,
    input  wire                     e_opened,
    input  wire [  `PK_ALLOC_W-1:0] e_alloc,
    input  wire [    `PK_ONU_W-1:0] e_onu,
    input  wire [   `PK_PROF_W-1:0] e_prof,
    input  wire [              9:0] e_ovh,
    input  wire [            127:0] e_ctx,
    input  wire [             63:0] e_crd,
    input  wire [   `PK_MAXR_W-1:0] e_maxr,
    input  wire [ `PK_WEIGHT_W-1:0] e_weight,
    input  wire [   `PK_RATE_W-1:0] e_assured,
    input  wire [  `PK_GRANT_W-1:0] e_tot,
    input  wire [     `PK_RATE_W:0] e_credit_sum,
    input  wire                     e_due,
    input  wire [             18:0] e_want,
    input  wire [             18:0] e_want_poll,
    input  wire [             19:0] e_want_ovh,
    input  wire [             19:0] e_want_poll_ovh,
    input  wire                     e_want_zero,
    input  wire                     e_rec_need,
    input  wire [           PW-1:0] e_prod_prev,
    input  wire                     e_open,
    input  wire [    `PK_DEF_W-1:0] e_deficit,
    output wire [  `PK_NUM_ONU-1:0] onu_opened,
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
    output wire                     cut_valid,
    output wire [    `PK_ONU_W-1:0] cut_onu,
    output wire [   `PK_WORD_W-1:0] cap_left,
    output wire [             27:0] sum_room,
    output wire [   `PK_WSUM_W-1:0] sum_weight_all,
    output wire [   `PK_WSUM_W-1:0] sum_weight_open,
    output wire [             17:0] sum_ovh,
    output wire                     busy
);

  // OUTPUT REGISTERS
  reg                   ctx_wr_en_reg;
  reg [`PK_ALLOC_W-1:0] ctx_wr_addr_reg;
  reg [          127:0] ctx_wr_data_reg;
  reg                   crd_wr_en_reg;
  reg [`PK_ALLOC_W-1:0] crd_wr_addr_reg;
  reg [           63:0] crd_wr_data_reg;
  reg                   gnt_valid_reg;
  reg [  `PK_ONU_W-1:0] gnt_onu_reg;
  reg [`PK_ALLOC_W-1:0] gnt_alloc_reg;
  reg [`PK_GRANT_W-1:0] gnt_words_reg;
  reg [ `PK_PROF_W-1:0] gnt_prof_reg;
  reg                   gnt_first_reg;
  reg                   gnt_last_reg;
  reg                   cut_valid_reg;
  reg [  `PK_ONU_W-1:0] cut_onu_reg;
  reg [           27:0] sum_room_reg;
  reg [ `PK_WSUM_W-1:0] sum_weight_all_reg;
  reg [ `PK_WSUM_W-1:0] sum_weight_open_reg;
  reg [           17:0] sum_ovh_reg;

  assign ctx_wr_en = ctx_wr_en_reg;
  assign ctx_wr_addr = ctx_wr_addr_reg;
  assign ctx_wr_data = ctx_wr_data_reg;
  assign crd_wr_en = crd_wr_en_reg;
  assign crd_wr_addr = crd_wr_addr_reg;
  assign crd_wr_data = crd_wr_data_reg;
  assign gnt_valid = gnt_valid_reg;
  assign gnt_onu = gnt_onu_reg;
  assign gnt_alloc = gnt_alloc_reg;
  assign gnt_words = gnt_words_reg;
  assign gnt_prof = gnt_prof_reg;
  assign gnt_first = gnt_first_reg;
  assign gnt_last = gnt_last_reg;
  assign cut_valid = cut_valid_reg;
  assign cut_onu = cut_onu_reg;
  assign sum_room = sum_room_reg;
  assign sum_weight_all = sum_weight_all_reg;
  assign sum_weight_open = sum_weight_open_reg;
  assign sum_ovh = sum_ovh_reg;

  wire pass1 = pass == 2'd1;
  wire pass2 = pass == 2'd2;
  wire pass3 = pass == 2'd3;

  reg [`PK_NUM_ONU-1:0] opened_reg;

  assign onu_opened = opened_reg;

  // STAGE L: TAKE LOOP
  // Capacity, records, polls and the ONU's opened flag carry from one slot to
  // the next here, so every candidate is formed before and only selected here.
  reg [`PK_WORD_W-1:0] cap_reg;
  reg [`PK_REC_CNT_W-1:0] recs_reg;
  reg [7:0] polls_reg;
  reg cur_opened_reg;

  wire poll_any = e_due && (polls_reg != 8'd0);
  wire opened_now = e_head ? e_opened : cur_opened_reg;
  wire [20:0] cap_ext = {4'd0, cap_reg};
  wire [20:0] left_bare = cap_ext - {2'b00, e_want};
  wire [20:0] left_ovh = cap_ext - {1'b0, e_want_ovh};
  wire [20:0] left_poll_bare = cap_ext - {2'b00, e_want_poll};
  wire [20:0] left_poll_ovh = cap_ext - {1'b0, e_want_poll_ovh};
  wire [20:0] cap_less_ovh = cap_ext - {11'd0, e_ovh};
  wire [20:0] left_sel = poll_any ? (opened_now ? left_poll_bare : left_poll_ovh)
                                  : (opened_now ? left_bare : left_ovh);
  wire [20:0] part_sel = opened_now ? cap_ext : cap_less_ovh;
  wire [18:0] want_sel = poll_any ? e_want_poll : e_want;
  wire want_zero = poll_any ? (e_want_poll == 19'd0) : e_want_zero;
  wire recs_out = (recs_reg == {`PK_REC_CNT_W{1'b0}}) && e_rec_need;
  wire fits = !left_sel[20];
  wire part_fits = !part_sel[20] && (part_sel != 21'd0);
  wire take_full = e_act && !want_zero && !recs_out && fits;
  wire take_part = e_act && !want_zero && !recs_out && !fits && part_fits;
  wire take_cut = e_act && !want_zero && !take_full;
  wire [`PK_GRANT_W-1:0] take_words = take_full ? want_sel[`PK_GRANT_W-1:0]
                                     : take_part ? part_sel[`PK_GRANT_W-1:0]
                                                 : {`PK_GRANT_W{1'b0}};
  wire take_any = take_full || take_part;

  assign cap_left = cap_reg;

  reg l_valid_reg, l_end_reg, l_act_reg, l_opened_end_reg;
  reg [ `PK_ALLOC_W-1:0] l_alloc_reg;
  reg [   `PK_ONU_W-1:0] l_onu_reg;
  reg [  `PK_PROF_W-1:0] l_prof_reg;
  reg [             9:0] l_ovh_reg;
  reg [           127:0] l_ctx_reg;
  reg [            63:0] l_crd_reg;
  reg [  `PK_MAXR_W-1:0] l_maxr_reg;
  reg [`PK_WEIGHT_W-1:0] l_weight_reg;
  reg [  `PK_RATE_W-1:0] l_assured_reg;
  reg [ `PK_GRANT_W-1:0] l_tot_reg;
  reg [    `PK_RATE_W:0] l_credit_sum_reg;
  reg [            18:0] l_want_reg;
  reg [ `PK_GRANT_W-1:0] l_grant_reg;
  reg                    l_cut_reg;
  reg [          PW-1:0] l_prod_prev_reg;
  reg                    l_open_reg;
  reg [   `PK_DEF_W-1:0] l_deficit_reg;

  always @(posedge clk) begin
    if (rst) begin
      l_valid_reg    <= 1'b0;
      l_act_reg      <= 1'b0;
      l_cut_reg      <= 1'b0;
      cap_reg        <= {`PK_WORD_W{1'b0}};
      recs_reg       <= {`PK_REC_CNT_W{1'b0}};
      polls_reg      <= 8'd0;
      cur_opened_reg <= 1'b0;
      opened_reg     <= {`PK_NUM_ONU{1'b0}};
    end else if (run_init) begin
      l_valid_reg    <= 1'b0;
      l_act_reg      <= 1'b0;
      l_cut_reg      <= 1'b0;
      cap_reg        <= cap_init;
      recs_reg       <= recs_init;
      polls_reg      <= polls_init;
      cur_opened_reg <= 1'b0;
      opened_reg     <= {`PK_NUM_ONU{1'b0}};
    end else begin
      l_valid_reg <= e_valid;
      l_act_reg   <= e_act;
      l_cut_reg   <= take_cut;
      if (e_valid) begin
        cur_opened_reg <= opened_now || take_any;
      end
      if (e_valid && e_end) begin
        opened_reg[e_onu] <= opened_now;
      end
      if (take_full) begin
        cap_reg <= left_sel[`PK_WORD_W-1:0];
      end else if (take_part) begin
        cap_reg <= {`PK_WORD_W{1'b0}};
      end
      if (take_any && e_rec_need) begin
        recs_reg <= recs_reg - 1'b1;
      end
      if (take_any && poll_any) begin
        polls_reg <= polls_reg - 8'd1;
      end
    end
  end

  always @(posedge clk) begin
    l_end_reg        <= e_end;
    l_opened_end_reg <= opened_now;
    l_alloc_reg      <= e_alloc;
    l_onu_reg        <= e_onu;
    l_prof_reg       <= e_prof;
    l_ovh_reg        <= e_ovh;
    l_ctx_reg        <= e_ctx;
    l_crd_reg        <= e_crd;
    l_maxr_reg       <= e_maxr;
    l_weight_reg     <= e_weight;
    l_assured_reg    <= e_assured;
    l_tot_reg        <= e_tot;
    l_credit_sum_reg <= e_credit_sum;
    l_want_reg       <= want_sel;
    l_grant_reg      <= take_words;
    l_prod_prev_reg  <= e_prod_prev;
    l_open_reg       <= e_open;
    l_deficit_reg    <= e_deficit;
  end

  // STAGE F: TOTALS AND REMAINDERS
  reg f_valid_reg, f_end_reg, f_act_reg, f_opened_end_reg;
  reg  [  `PK_ALLOC_W-1:0] f_alloc_reg;
  reg  [    `PK_ONU_W-1:0] f_onu_reg;
  reg  [   `PK_PROF_W-1:0] f_prof_reg;
  reg  [              9:0] f_ovh_reg;
  reg  [            127:0] f_ctx_reg;
  reg  [             63:0] f_crd_reg;
  reg  [   `PK_MAXR_W-1:0] f_maxr_reg;
  reg  [ `PK_WEIGHT_W-1:0] f_weight_reg;
  reg  [   `PK_RATE_W-1:0] f_assured_reg;
  reg  [  `PK_GRANT_W-1:0] f_tot_reg;
  reg  [    `PK_EST_W-1:0] f_est_reg;
  reg  [`PK_RATE_FRAC-1:0] f_credit_frac_reg;
  reg  [     `PK_RATE_W:0] f_credit_left_reg;
  reg                      f_short_reg;
  reg  [           PW-1:0] f_prod_prev_reg;
  reg                      f_open_reg;
  reg  [    `PK_DEF_W-1:0] f_deficit_left_reg;

  wire [      `PK_EST_W:0] l_est_left = {1'b0, l_ctx_reg[`PK_ACX_EST]} - {8'd0, l_grant_reg};

  always @(posedge clk) begin
    if (rst) begin
      f_valid_reg <= 1'b0;
      f_act_reg <= 1'b0;
      cut_valid_reg <= 1'b0;
    end else begin
      f_valid_reg <= l_valid_reg;
      f_act_reg <= l_act_reg;
      cut_valid_reg <= l_cut_reg;
    end
  end

  always @(posedge clk) begin
    f_end_reg          <= l_end_reg;
    f_opened_end_reg   <= l_opened_end_reg;
    f_alloc_reg        <= l_alloc_reg;
    f_onu_reg          <= l_onu_reg;
    cut_onu_reg        <= l_onu_reg;
    f_prof_reg         <= l_prof_reg;
    f_ovh_reg          <= l_ovh_reg;
    f_ctx_reg          <= l_ctx_reg;
    f_crd_reg          <= l_crd_reg;
    f_maxr_reg         <= l_maxr_reg;
    f_weight_reg       <= l_weight_reg;
    f_assured_reg      <= l_assured_reg;
    f_tot_reg          <= l_tot_reg + l_grant_reg;
    f_est_reg          <= l_est_left[`PK_EST_W] ? {`PK_EST_W{1'b0}} : l_est_left[`PK_EST_W-1:0];
    f_credit_frac_reg  <= l_credit_sum_reg[`PK_RATE_FRAC-1:0];
    f_credit_left_reg  <= l_credit_sum_reg - {1'b0, l_grant_reg, 6'd0};
    f_short_reg        <= {2'b00, l_grant_reg} < l_want_reg;
    f_prod_prev_reg    <= l_prod_prev_reg;
    f_open_reg         <= l_open_reg;
    f_deficit_left_reg <= l_deficit_reg - {l_grant_reg, 8'd0};
  end

  // STAGE G: WRITE BACK AND GRANT BEATS
  reg g_valid_reg, g_end_reg, g_act_reg, g_opened_end_reg;
  reg [9:0] g_ovh_reg;
  reg [`PK_WEIGHT_W-1:0] g_weight_reg;
  reg [`PK_EST_W-1:0] g_est_reg;
  reg [`PK_MAXR_W:0] g_cap_room_reg;
  reg [PW-1:0] g_prod_prev_reg;

  wire f_est_zero = f_est_reg == {`PK_EST_W{1'b0}};
  wire [`PK_GRANT_W-1:0] f_tot_pinned = pass3 ? f_tot_reg + pin_words : f_tot_reg;
  wire [`PK_HIST_W-1:0] f_hist = {frame_t16[`PK_TAG_W-1:0], f_tot_pinned};
  wire [`PK_RATE_W-1:0] f_assured_next =
      f_est_zero ? {{(`PK_RATE_W - `PK_RATE_FRAC) {1'b0}}, f_credit_frac_reg} :
      (f_short_reg && (f_credit_left_reg > {1'b0, f_assured_reg})) ? f_assured_reg :
      f_credit_left_reg[`PK_RATE_W-1:0];
  wire [`PK_DEF_W-1:0] f_deficit_next = f_est_zero ? {`PK_DEF_W{1'b0}} :
                                        f_open_reg ? f_deficit_left_reg : f_crd_reg[`PK_CRD_DEFICIT];

  reg [127:0] f_ctx_next_reg;
  reg [63:0] f_crd_next_reg;

  always @(*) begin
    f_ctx_next_reg = f_ctx_reg;
    f_ctx_next_reg[`PK_ACX_EST] = f_est_reg;
    case (t_mod3)
      2'd0:    f_ctx_next_reg[`PK_ACX_H0] = f_hist;
      2'd1:    f_ctx_next_reg[`PK_ACX_H1] = f_hist;
      default: f_ctx_next_reg[`PK_ACX_H2] = f_hist;
    endcase
    if (pass3 && (f_tot_pinned != {`PK_GRANT_W{1'b0}})) begin
      f_ctx_next_reg[`PK_ACX_LGF] = frame_t16;
    end
    f_crd_next_reg = f_crd_reg;
    if (pass1) f_crd_next_reg[`PK_CRD_FIXED] = f_credit_frac_reg;
    if (pass2) f_crd_next_reg[`PK_CRD_ASSURED] = f_assured_next;
    if (pass3) f_crd_next_reg[`PK_CRD_DEFICIT] = f_deficit_next;
  end

  always @(posedge clk) begin
    if (rst) begin
      g_valid_reg <= 1'b0;
      g_act_reg <= 1'b0;
      ctx_wr_en_reg <= 1'b0;
      crd_wr_en_reg <= 1'b0;
    end else begin
      g_valid_reg <= f_valid_reg;
      g_act_reg <= f_act_reg;
      ctx_wr_en_reg <= f_act_reg;
      crd_wr_en_reg <= f_act_reg;
    end
  end

  always @(posedge clk) begin
    ctx_wr_addr_reg  <= f_alloc_reg;
    ctx_wr_data_reg  <= f_ctx_next_reg;
    crd_wr_addr_reg  <= f_alloc_reg;
    crd_wr_data_reg  <= f_crd_next_reg;
    g_end_reg        <= f_end_reg;
    g_opened_end_reg <= f_opened_end_reg;
    g_ovh_reg        <= f_ovh_reg;
    g_weight_reg     <= f_weight_reg;
    g_est_reg        <= f_est_reg;
    g_cap_room_reg   <= {1'b0, f_maxr_reg} - {1'b0, f_tot_reg};
    g_prod_prev_reg  <= f_prod_prev_reg;
  end

  // One beat is held back so that the last visited allocation of an ONU can
  // be marked when the ONU's end slot arrives.
  reg                    hold_valid_reg;
  reg                    hold_first_reg;
  reg  [  `PK_ONU_W-1:0] hold_onu_reg;
  reg  [`PK_ALLOC_W-1:0] hold_alloc_reg;
  reg  [`PK_GRANT_W-1:0] hold_words_reg;
  reg  [ `PK_PROF_W-1:0] hold_prof_reg;
  reg                    onu_started_reg;

  wire                   beat_slot = pass3 && f_valid_reg && (f_act_reg || f_end_reg);

  always @(posedge clk) begin
    if (rst || run_init) begin
      hold_valid_reg  <= 1'b0;
      onu_started_reg <= 1'b0;
      gnt_valid_reg   <= 1'b0;
      gnt_first_reg   <= 1'b0;
      gnt_last_reg    <= 1'b0;
    end else begin
      gnt_valid_reg <= beat_slot && hold_valid_reg;
      gnt_first_reg <= beat_slot && hold_valid_reg && hold_first_reg;
      gnt_last_reg  <= beat_slot && hold_valid_reg && f_end_reg;
      if (beat_slot) begin
        hold_valid_reg  <= f_act_reg;
        onu_started_reg <= f_act_reg;
      end
    end
  end

  always @(posedge clk) begin
    gnt_onu_reg   <= hold_onu_reg;
    gnt_alloc_reg <= hold_alloc_reg;
    gnt_words_reg <= hold_words_reg;
    gnt_prof_reg  <= hold_prof_reg;
    if (f_act_reg) begin
      hold_first_reg <= !onu_started_reg;
      hold_onu_reg   <= f_onu_reg;
      hold_alloc_reg <= f_alloc_reg;
      hold_words_reg <= f_tot_reg;
      hold_prof_reg  <= f_prof_reg;
    end
  end

  // STAGE H: ROOM AFTER THE ASSURED GRANT
  reg h_valid_reg, h_end_reg, h_act_reg, h_opened_end_reg;
  reg [9:0] h_ovh_reg;
  reg [`PK_WEIGHT_W-1:0] h_weight_reg;
  reg [`PK_GRANT_W-1:0] h_room_reg;
  reg [PW-1:0] h_prod_prev_reg;

  wire [`PK_GRANT_W-1:0] g_cap_room_pos = g_cap_room_reg[`PK_MAXR_W] ? {`PK_GRANT_W{1'b0}}
                                                                 : g_cap_room_reg[`PK_GRANT_W-1:0];

  always @(posedge clk) begin
    if (rst) begin
      h_valid_reg <= 1'b0;
      h_act_reg   <= 1'b0;
    end else begin
      h_valid_reg <= g_valid_reg;
      h_act_reg   <= g_act_reg;
    end
  end

  always @(posedge clk) begin
    h_end_reg <= g_end_reg;
    h_opened_end_reg <= g_opened_end_reg;
    h_ovh_reg <= g_ovh_reg;
    h_weight_reg <= g_weight_reg;
    h_room_reg       <= ({7'd0, g_cap_room_pos} > g_est_reg) ? g_est_reg[`PK_GRANT_W-1:0] : g_cap_room_pos;
    h_prod_prev_reg <= g_prod_prev_reg;
  end

  // STAGE I: CLASSIFICATION
  reg i_valid_reg, i_end_reg, i_act_reg, i_opened_end_reg;
  reg [             9:0] i_ovh_reg;
  reg [`PK_WEIGHT_W-1:0] i_weight_reg;
  reg [ `PK_GRANT_W-1:0] i_room_reg;
  reg                    i_classified_reg;
  reg                    i_limited_reg;

  always @(posedge clk) begin
    if (rst) begin
      i_valid_reg <= 1'b0;
      i_act_reg   <= 1'b0;
    end else begin
      i_valid_reg <= h_valid_reg;
      i_act_reg   <= h_act_reg;
    end
  end

  always @(posedge clk) begin
    i_end_reg <= h_end_reg;
    i_opened_end_reg <= h_opened_end_reg;
    i_ovh_reg <= h_ovh_reg;
    i_weight_reg <= h_weight_reg;
    i_room_reg <= h_room_reg;
    i_classified_reg <= (h_room_reg != {`PK_GRANT_W{1'b0}}) && (h_weight_reg != {`PK_WEIGHT_W{1'b0}});
    i_limited_reg <= {8'd0, h_room_reg, 18'd0} < h_prod_prev_reg;
  end

  // STAGE J: PASS 2 SUMS
  reg onu_classified_reg;

  always @(posedge clk) begin
    if (rst || run_init) begin
      sum_room_reg        <= 28'd0;
      sum_weight_all_reg  <= {`PK_WSUM_W{1'b0}};
      sum_weight_open_reg <= {`PK_WSUM_W{1'b0}};
      sum_ovh_reg         <= 18'd0;
      onu_classified_reg  <= 1'b0;
    end else if (pass2 && i_valid_reg) begin
      if (i_act_reg && i_classified_reg) begin
        onu_classified_reg <= 1'b1;
        sum_weight_all_reg <= sum_weight_all_reg + {10'd0, i_weight_reg};
        if (i_limited_reg) begin
          sum_room_reg <= sum_room_reg + {11'd0, i_room_reg};
        end else begin
          sum_weight_open_reg <= sum_weight_open_reg + {10'd0, i_weight_reg};
        end
      end
      if (i_end_reg) begin
        onu_classified_reg <= 1'b0;
        if (onu_classified_reg && !i_opened_end_reg) begin
          sum_ovh_reg <= sum_ovh_reg + {8'd0, i_ovh_reg};
        end
      end
    end
  end

  wire unused_bits = &{1'b0, left_sel[19:`PK_WORD_W]};

  assign busy = l_valid_reg || f_valid_reg || g_valid_reg || h_valid_reg || i_valid_reg;

endmodule
