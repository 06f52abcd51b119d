// Discovery and ranging windows, one at a time, with the EqD from the arrival.
`include "pk_defs.vh"

module pk_range_win (
    input  wire                   clk,
    input  wire                   rst,
    input  wire [`PK_FRAME_W-1:0] tb_frame,
    input  wire                   tb_cutoff,
    input  wire                   tb_slip,
    input  wire [  `PK_TAG_W-1:0] tb_l0_tag,
    input  wire [ `PK_WORD_W-1:0] tb_l0_word,
    input  wire [  `PK_EQD_W-1:0] cfg_eqd_max,
    input  wire [           15:0] cfg_resp_time,
    input  wire [ `PK_WORD_W-1:0] cfg_qw_allow,
    input  wire [           15:0] cfg_disc_period,
    input  wire [ `PK_WORD_W-1:0] cfg_disc_spread,
    input  wire [            3:0] cfg_range_retry,
    input  wire [            7:0] cfg_guard,
    input  wire [            7:0] cfg_preamble,
    input  wire [            7:0] cfg_delim,
    input  wire                   disc_now,
    input  wire                   cfg_swap,
    input  wire [`PK_NUM_ONU-1:0] cfg_onu_changed,
    input  wire [`PK_NUM_ONU-1:0] wait_vec,
    input  wire                   done_valid,
    input  wire [  `PK_TAG_W-1:0] done_tag,
    input  wire                   done_aborted,
    input  wire                   meas_valid,
    input  wire [ `PK_WORD_W-1:0] meas_word,
    input  wire [            4:0] meas_bit,
    output wire                   qw_valid,
    input  wire                   qw_ready,
    output wire [ `PK_WORD_W-1:0] qw_start,
    output wire [`PK_GRANT_W-1:0] qw_words,
    output wire                   qw_last,
    output wire [  `PK_QWI_W-1:0] qw_info,
    output wire                   res_valid,
    input  wire                   res_ready,
    output wire                   res_ok,
    output wire [  `PK_ONU_W-1:0] res_onu,
    output wire [  `PK_EQD_W-1:0] res_eqd,
    output wire                   ev_disc_ovf,
    output wire [           21:0] disc_log_data,
    output wire                   disc_log_valid,
    output wire [            5:0] disc_log_level,
    input  wire                   disc_log_pop
);

  localparam N = `PK_NUM_ONU;
  localparam OW = `PK_ONU_W;
  localparam WW = `PK_WORD_W;
  localparam GROUPS = 16;
  localparam GSIZE = N / GROUPS;
  localparam [OW-1:0] GSTEP = GSIZE[OW-1:0];  // group size as an ONU number
  localparam [9:0] SETTLE = 10'd512;  // cycles from the last word to the result

  // GEOMETRY AND PLACEMENT
  wire [    10:0] blen;
  wire [    19:0] rconst;
  wire [     1:0] place_fits;
  wire [     1:0] place_two;
  wire [     1:0] place_gin2;
  wire [     1:0] place_end2;
  wire [2*WW-1:0] place_w;
  wire [2*WW-1:0] place_gword;
  wire [2*WW-1:0] place_eword;
  wire [    39:0] place_len;
  wire [    39:0] place_k1;

  pk_range_place u_place (
      .clk            (clk),
      .cfg_eqd_max    (cfg_eqd_max),
      .cfg_resp_time  (cfg_resp_time),
      .cfg_qw_allow   (cfg_qw_allow),
      .cfg_disc_spread(cfg_disc_spread),
      .cfg_guard      (cfg_guard),
      .cfg_preamble   (cfg_preamble),
      .cfg_delim      (cfg_delim),
      .blen           (blen),
      .rconst         (rconst),
      .place_fits     (place_fits),
      .place_two      (place_two),
      .place_gin2     (place_gin2),
      .place_end2     (place_end2),
      .place_w        (place_w),
      .place_gword    (place_gword),
      .place_eword    (place_eword),
      .place_len      (place_len),
      .place_k1       (place_k1)
  );

  // CANDIDATE SEARCH
  // Two priority encoders over 16 groups of N/16, one on the ONUs from the
  // start pointer up and one on all, so the lower one covers the wrap.
  integer                 g;
  integer                 k;

  reg                     c0_reg;
  reg                     c1_reg;
  reg                     c2_reg;
  reg     [        N-1:0] snap_reg;
  reg     [       OW-1:0] last_onu_reg;
  reg     [       OW-1:0] start_reg;
  reg     [`PK_TAG_W-1:0] tag_t_reg;

  reg     [   GROUPS-1:0] any_hi_reg;
  reg     [   GROUPS-1:0] any_all_reg;
  reg     [ 4*GROUPS-1:0] idx_hi_reg;
  reg     [ 4*GROUPS-1:0] idx_all_reg;
  reg                     found_hi_reg;
  reg                     found_all_reg;
  reg     [       OW-1:0] onu_hi_reg;
  reg     [       OW-1:0] onu_all_reg;

  reg     [        N-1:0] from_start;
  reg     [   GROUPS-1:0] any_hi;
  reg     [   GROUPS-1:0] any_all;
  reg     [ 4*GROUPS-1:0] idx_hi;
  reg     [ 4*GROUPS-1:0] idx_all;

  always @(*) begin
    for (k = 0; k < N; k = k + 1) begin
      from_start[k] = snap_reg[k] && (k >= start_reg);
    end
    for (g = 0; g < GROUPS; g = g + 1) begin
      any_hi[g] = 1'b0;
      any_all[g] = 1'b0;
      idx_hi[4*g+:4] = 4'd0;
      idx_all[4*g+:4] = 4'd0;
      for (k = GSIZE - 1; k >= 0; k = k - 1) begin
        if (from_start[g*GSIZE+k]) begin
          any_hi[g] = 1'b1;
          idx_hi[4*g+:4] = k[3:0];
        end
        if (snap_reg[g*GSIZE+k]) begin
          any_all[g] = 1'b1;
          idx_all[4*g+:4] = k[3:0];
        end
      end
    end
  end

  reg          pick_hi;
  reg          pick_all;
  reg [OW-1:0] pick_hi_onu;
  reg [OW-1:0] pick_all_onu;

  always @(*) begin
    pick_hi = 1'b0;
    pick_all = 1'b0;
    pick_hi_onu = {OW{1'b0}};
    pick_all_onu = {OW{1'b0}};
    for (g = GROUPS - 1; g >= 0; g = g - 1) begin
      if (any_hi_reg[g]) begin
        pick_hi = 1'b1;
        pick_hi_onu = g[OW-1:0] * GSTEP + {{(OW - 4) {1'b0}}, idx_hi_reg[4*g+:4]};
      end
      if (any_all_reg[g]) begin
        pick_all = 1'b1;
        pick_all_onu = g[OW-1:0] * GSTEP + {{(OW - 4) {1'b0}}, idx_all_reg[4*g+:4]};
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      c0_reg <= 1'b0;
      c1_reg <= 1'b0;
      c2_reg <= 1'b0;
    end else begin
      c0_reg <= tb_cutoff;
      c1_reg <= c0_reg;
      c2_reg <= c1_reg;
    end
    if (tb_cutoff) begin
      snap_reg  <= wait_vec;
      start_reg <= last_onu_reg + 1'b1;
      tag_t_reg <= tb_frame[`PK_TAG_W-1:0] + 3'd2;
    end
    any_hi_reg    <= any_hi;
    any_all_reg   <= any_all;
    idx_hi_reg    <= idx_hi;
    idx_all_reg   <= idx_all;
    found_hi_reg  <= pick_hi;
    found_all_reg <= pick_all;
    onu_hi_reg    <= pick_hi_onu;
    onu_all_reg   <= pick_all_onu;
  end

  // WINDOW STATE
  reg out_reg;  // a window is outstanding
  reg kind_disc_reg;
  reg [OW-1:0] onu_reg;
  reg [`PK_TAG_W-1:0] win_tag_reg;
  reg [WW-1:0] w_reg;
  reg [19:0] len_reg;
  reg [19:0] k1_reg;  // words from the window start to word 0 of the next frame
  reg two_reg;
  reg gin2_reg;  // grant in the second part
  reg [WW-1:0] gword_reg;
  reg [10:0] wblen_reg;
  reg [19:0] wrconst_reg;
  reg [`PK_EQD_W-1:0] weqd_max_reg;
  reg p2_pend_reg;
  reg [`PK_TAG_W-1:0] end_tag_reg;
  reg [WW-1:0] end_word_reg;
  reg reached_reg;
  reg [9:0] settle_reg;

  reg disc_pend_reg;
  reg [15:0] period_cnt_reg;
  reg retry_reg;
  reg [3:0] attempts_reg;

  // Candidate order: retry, waiting ONU, discovery.
  wire rng_cand = retry_reg || found_hi_reg || found_all_reg;
  wire [OW-1:0] rng_onu = retry_reg ? onu_reg : (found_hi_reg ? onu_hi_reg : onu_all_reg);
  wire take_rng = c2_reg && !out_reg && rng_cand && place_fits[0];
  wire take_disc = c2_reg && !out_reg && !rng_cand && disc_pend_reg && place_fits[1];
  wire take = take_rng || take_disc;
  wire take_kind = !take_rng;
  wire take_one = !place_two[take_kind];

  // A slip after a cutoff and before its decision is taken discards the frame
  // planned from that cutoff. Its window is decided and then dropped at once.
  reg slip_seen_reg;
  wire take_drop = take && (slip_seen_reg || tb_slip);

  wire cancel_abort = done_valid && done_aborted &&
      ((done_tag == win_tag_reg) || (two_reg && (done_tag == win_tag_reg + 1'b1)));
  wire cancel_swap = cfg_swap && !kind_disc_reg && cfg_onu_changed[onu_reg];
  wire cancel = out_reg && (tb_slip || cancel_abort || cancel_swap);

  wire resolve;
  wire eqd_ok;
  wire final_fail;

  // LIST TO THE PLAN
  // Every cutoff gets one list: the second part of the open window at once, or
  // the decision (a window or an empty beat) once the search is through.
  reg list_reg;
  reg list_empty_reg;
  reg list_p2_reg;

  always @(posedge clk) begin
    if (rst) begin
      list_reg <= 1'b0;
      list_empty_reg <= 1'b0;
      list_p2_reg <= 1'b0;
    end else begin
      if (qw_valid && qw_ready) begin
        list_reg <= 1'b0;
      end
      if (tb_cutoff) begin
        list_reg <= p2_pend_reg && !cancel;
        list_p2_reg <= p2_pend_reg && !cancel;
        list_empty_reg <= 1'b0;
      end
      if (c2_reg && !list_p2_reg) begin
        list_reg <= 1'b1;
        list_empty_reg <= !take || take_drop;
      end
    end
  end

  wire [19:0] p1_words = two_reg ? k1_reg : len_reg;
  wire [19:0] p2_words = len_reg - k1_reg;

  assign qw_valid = list_reg;
  assign qw_start = (list_p2_reg || list_empty_reg) ? {WW{1'b0}} : w_reg;
  assign qw_words = list_empty_reg ? {`PK_GRANT_W{1'b0}} :
      (list_p2_reg ? p2_words[`PK_GRANT_W-1:0] : p1_words[`PK_GRANT_W-1:0]);
  assign qw_last = 1'b1;
  assign qw_info = {
    kind_disc_reg ? `PK_KIND_DISCOVERY : `PK_KIND_RANGING,
    onu_reg,
    !list_p2_reg,
    list_p2_reg || !two_reg,
    list_p2_reg == gin2_reg,
    gword_reg,
    wblen_reg[9:0]
  };

  // SLIPS BEFORE THE DECISION
  // A slip that also follows a newer cutoff stays set for the decision of that one.
  always @(posedge clk) begin
    if (rst) begin
      slip_seen_reg <= 1'b0;
    end else if (tb_slip && (c0_reg || c1_reg)) begin
      slip_seen_reg <= 1'b1;
    end else if (c2_reg) begin
      slip_seen_reg <= 1'b0;
    end
  end

  // WINDOW CONTROL
  always @(posedge clk) begin
    if (rst) begin
      out_reg        <= 1'b0;
      kind_disc_reg  <= 1'b0;
      onu_reg        <= {OW{1'b0}};
      last_onu_reg   <= {OW{1'b1}};
      two_reg        <= 1'b0;
      p2_pend_reg    <= 1'b0;
      reached_reg    <= 1'b0;
      settle_reg     <= 10'd0;
      disc_pend_reg  <= 1'b0;
      period_cnt_reg <= 16'd0;
      retry_reg      <= 1'b0;
      attempts_reg   <= 4'd0;
    end else begin
      // Period count and requests
      if (tb_cutoff && (cfg_disc_period != 16'd0)) begin
        if (period_cnt_reg + 1'b1 >= cfg_disc_period) begin
          period_cnt_reg <= 16'd0;
          disc_pend_reg  <= 1'b1;
        end else begin
          period_cnt_reg <= period_cnt_reg + 1'b1;
        end
      end
      if (take_disc) begin
        disc_pend_reg <= 1'b0;
      end
      if (disc_now) begin
        disc_pend_reg <= 1'b1;
      end

      if (tb_cutoff && p2_pend_reg) begin
        p2_pend_reg <= 1'b0;
      end

      if (take) begin
        out_reg       <= 1'b1;
        kind_disc_reg <= take_disc;
        onu_reg       <= take_rng ? rng_onu : {OW{1'b0}};
        two_reg       <= !take_one;
        p2_pend_reg   <= !take_one;
        reached_reg   <= 1'b0;
        settle_reg    <= 10'd0;
        if (take_rng) begin
          last_onu_reg <= rng_onu;
        end
      end

      if (out_reg && !reached_reg) begin
        if (((tb_l0_tag == end_tag_reg) && (tb_l0_word >= end_word_reg)) ||
            (tb_l0_tag == end_tag_reg + 1'b1)) begin
          reached_reg <= 1'b1;
        end
      end
      if (reached_reg && (settle_reg != SETTLE)) begin
        settle_reg <= settle_reg + 1'b1;
      end

      if (resolve && !kind_disc_reg) begin
        if (eqd_ok) begin
          retry_reg    <= 1'b0;
          attempts_reg <= 4'd0;
        end else if (final_fail) begin
          retry_reg    <= 1'b0;
          attempts_reg <= 4'd0;
        end else begin
          retry_reg    <= 1'b1;
          attempts_reg <= attempts_reg + 1'b1;
        end
      end
      if (resolve) begin
        out_reg <= 1'b0;
      end

      if (cancel || take_drop) begin
        out_reg     <= 1'b0;
        p2_pend_reg <= 1'b0;
      end
      if (cfg_swap && cfg_onu_changed[onu_reg]) begin
        retry_reg    <= 1'b0;
        attempts_reg <= 4'd0;
      end
    end
  end

  always @(posedge clk) begin
    if (take) begin
      win_tag_reg  <= tag_t_reg;
      w_reg        <= place_w[take_kind*WW+:WW];
      len_reg      <= place_len[take_kind*20+:20];
      k1_reg       <= place_k1[take_kind*20+:20];
      gin2_reg     <= place_gin2[take_kind];
      gword_reg    <= place_gword[take_kind*WW+:WW];
      wblen_reg    <= blen;
      wrconst_reg  <= rconst;
      weqd_max_reg <= cfg_eqd_max;
      end_tag_reg  <= place_end2[take_kind] ? tag_t_reg + 1'b1 : tag_t_reg;
      end_word_reg <= place_eword[take_kind*WW+:WW];
    end
  end

  // MEASUREMENTS
  reg m1_valid_reg;
  reg [WW-1:0] m1_word_reg;
  reg [4:0] m1_bit_reg;
  reg [`PK_TAG_W-1:0] m1_tag_reg;
  reg m2_valid_reg;
  reg [WW-1:0] m2_word_reg;
  reg [4:0] m2_bit_reg;
  reg m2_in_t_reg;
  reg m2_in_t1_reg;
  reg [19:0] m2_d0_reg;
  reg [19:0] m2_d1_reg;
  reg m3_valid_reg;
  reg [WW-1:0] m3_word_reg;
  reg [4:0] m3_bit_reg;
  reg [19:0] m3_off_reg;

  // A word not below the current one can only be from the previous frame.
  wire [`PK_TAG_W-1:0] meas_tag = (meas_word < tb_l0_word) ? tb_l0_tag : tb_l0_tag - 1'b1;
  wire m2_inside = (m2_in_t_reg && !m2_d0_reg[19] && (m2_d0_reg < len_reg)) ||
      (m2_in_t1_reg && (m2_d1_reg < len_reg));

  always @(posedge clk) begin
    if (rst) begin
      m1_valid_reg <= 1'b0;
      m2_valid_reg <= 1'b0;
      m3_valid_reg <= 1'b0;
    end else begin
      m1_valid_reg <= meas_valid;
      m2_valid_reg <= m1_valid_reg;
      m3_valid_reg <= m2_valid_reg && m2_inside && (out_reg && !cancel);
    end
    m1_word_reg  <= meas_word;
    m1_bit_reg   <= meas_bit;
    m1_tag_reg   <= meas_tag;
    m2_word_reg  <= m1_word_reg;
    m2_bit_reg   <= m1_bit_reg;
    m2_in_t_reg  <= m1_tag_reg == win_tag_reg;
    m2_in_t1_reg <= m1_tag_reg == win_tag_reg + 1'b1;
    m2_d0_reg    <= {3'd0, m1_word_reg} - {3'd0, w_reg};
    m2_d1_reg    <= {3'd0, m1_word_reg} + k1_reg;
    m3_word_reg  <= m2_word_reg;
    m3_bit_reg   <= m2_bit_reg;
    m3_off_reg   <= m2_in_t_reg ? m2_d0_reg : m2_d1_reg;
  end

  // ARRIVALS OF A RANGING WINDOW
  reg [ 1:0] arrivals_reg;  // saturates at two
  reg [19:0] first_off_reg;
  reg [ 4:0] first_bit_reg;

  always @(posedge clk) begin
    if (rst) begin
      arrivals_reg <= 2'd0;
    end else if (take) begin
      arrivals_reg <= 2'd0;
    end else if (m3_valid_reg && !kind_disc_reg && (arrivals_reg != 2'd2)) begin
      arrivals_reg <= arrivals_reg + 1'b1;
    end
    if (m3_valid_reg && (arrivals_reg == 2'd0)) begin
      first_off_reg <= m3_off_reg;
      first_bit_reg <= m3_bit_reg;
    end
  end

  // EQD
  reg         e1_reg;
  reg         e2_reg;
  reg  [20:0] e1_diff_reg;
  reg  [26:0] e2_eqd_reg;
  reg         e2_one_reg;

  wire        settled = out_reg && (settle_reg == SETTLE) && !e1_reg && !e2_reg;

  always @(posedge clk) begin
    if (rst) begin
      e1_reg <= 1'b0;
      e2_reg <= 1'b0;
    end else begin
      e1_reg <= settled && !cancel && !e1_reg;
      e2_reg <= e1_reg && !cancel;
    end
    e1_diff_reg <= {1'b0, wrconst_reg} - {1'b0, first_off_reg};
    e2_eqd_reg  <= {e1_diff_reg[20], e1_diff_reg, 5'd0} - {22'd0, first_bit_reg};
    e2_one_reg  <= arrivals_reg == 2'd1;
  end

  assign eqd_ok = e2_one_reg && !e2_eqd_reg[26] && (e2_eqd_reg[25:0] <= {4'd0, weqd_max_reg});
  wire [3:0] retry_limit = (cfg_range_retry == 4'd0) ? 4'd1 : cfg_range_retry;
  assign final_fail = !eqd_ok && ({1'b0, attempts_reg} + 5'd1 >= {1'b0, retry_limit});
  assign resolve = e2_reg && !cancel;

  // RESULT
  reg res_valid_reg;
  reg res_ok_reg;
  reg [OW-1:0] res_onu_reg;
  reg [`PK_EQD_W-1:0] res_eqd_reg;

  always @(posedge clk) begin
    if (rst) begin
      res_valid_reg <= 1'b0;
    end else if (resolve && !kind_disc_reg && (eqd_ok || final_fail)) begin
      res_valid_reg <= 1'b1;
    end else if (res_ready) begin
      res_valid_reg <= 1'b0;
    end
    if (resolve) begin
      res_ok_reg  <= eqd_ok;
      res_onu_reg <= onu_reg;
      res_eqd_reg <= e2_eqd_reg[`PK_EQD_W-1:0];
    end
  end

  assign res_valid = res_valid_reg;
  assign res_ok    = res_ok_reg;
  assign res_onu   = res_onu_reg;
  assign res_eqd   = res_eqd_reg;

  // DISCOVERY LOG
  wire log_push = m3_valid_reg && kind_disc_reg;
  wire log_ready;
  wire [5:0] log_count;
  reg ovf_reg;

  pk_fifo #(
      .DEPTH(32),
      .WIDTH(22)
  ) u_log (
      .clk(clk),
      .rst(rst),
      .in_valid(log_push),
      .in_data({m3_bit_reg, m3_word_reg}),
      .in_ready(log_ready),
      .out_valid(disc_log_valid),
      .out_data(disc_log_data),
      .out_ready(disc_log_pop),
      .count(log_count)
  );

  always @(posedge clk) begin
    if (rst) begin
      ovf_reg <= 1'b0;
    end else begin
      ovf_reg <= log_push && !log_ready;
    end
  end

  assign ev_disc_ovf    = ovf_reg;
  assign disc_log_level = log_count;

  wire unused_ok = ^{
    tb_frame[`PK_FRAME_W-1:`PK_TAG_W],
    wblen_reg[10],
    p1_words[19:`PK_GRANT_W],
    p2_words[19:`PK_GRANT_W]
  };

endmodule
