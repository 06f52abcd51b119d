// Commit check of the shadow bank: a sweep of the profiles, ONU table, SLA table and pinned slots.
`include "pk_defs.vh"

/* verilator lint_off UNUSEDSIGNAL */  // the check reads only the fields of its rules
module pk_csr_check (
    input  wire                   clk,
    input  wire                   rst,
    input  wire                   start,
    input  wire [          255:0] profiles,
    input  wire [         2047:0] pinned,
    input  wire [ `PK_FCYC_W-1:0] cutoff,
    input  wire [ `PK_FCYC_W-1:0] deadline,
    input  wire [ `PK_WORD_W-1:0] t_eq,
    input  wire [           15:0] tx_latency,
    input  wire [ `PK_WORD_W-1:0] qw_allow,
    input  wire [  `PK_EQD_W-1:0] eqd_max,
    input  wire [           15:0] resp_time,
    input  wire [            7:0] poll_limit,
    input  wire [           15:0] poll_words,
    output wire                   onu_rd_en,
    output wire [  `PK_ONU_W-1:0] onu_rd_addr,
    input  wire                   onu_rd_valid,
    input  wire [           63:0] onu_rd_data,
    output wire                   sla_rd_en,
    output wire [`PK_ALLOC_W-1:0] sla_rd_addr,
    input  wire                   sla_rd_valid,
    input  wire [          127:0] sla_rd_data,
    output wire                   busy,
    output wire                   done,
    output wire                   pass,
    output wire [            3:0] reason,
    output wire [`PK_ALLOC_W-1:0] index,
    output wire [          159:0] pin_order,
    output wire [            5:0] pin_count,
    output wire [          255:0] pin_onu,
    output wire [           63:0] pin_prof,
    output wire [            9:0] ovh_max,
    output wire [           17:0] abort_lead
);
  /* verilator lint_on UNUSEDSIGNAL */

  localparam [4:0] C_IDLE = 5'd0;
  localparam [4:0] C_PRF0 = 5'd1;
  localparam [4:0] C_PRF1 = 5'd2;
  localparam [4:0] C_PRF2 = 5'd3;
  localparam [4:0] C_PRF3 = 5'd4;
  localparam [4:0] C_ONU = 5'd5;
  localparam [4:0] C_SLA = 5'd6;
  localparam [4:0] C_PIN = 5'd7;
  localparam [4:0] C_SORT = 5'd8;
  localparam [4:0] C_OVL = 5'd9;
  localparam [4:0] C_TIME0 = 5'd10;
  localparam [4:0] C_TIME1 = 5'd11;
  localparam [4:0] C_TIME2 = 5'd12;
  localparam [4:0] C_SUM0 = 5'd13;
  localparam [4:0] C_SUM1 = 5'd14;
  localparam [4:0] C_SUM2 = 5'd15;
  localparam [4:0] C_SUM3 = 5'd16;
  localparam [4:0] C_SUM4 = 5'd17;
  localparam [4:0] C_END = 5'd18;

  localparam [3:0] DRAIN = 4'd8;  // covers the read latency and the data pipelines
  localparam [3:0] OVL_DRAIN = 4'd2;
  localparam [9:0] LAST_ALLOC = 10'd1023;
  localparam [31:0] FRAME_WORDS = `PK_FRAME_WORDS;
  localparam [18:0] FRAME_END = `PK_FRAME_WORDS;

  reg [4:0] state_reg;
  reg [10:0] issue_reg;  // read address, then step counter
  reg [3:0] drain_reg;

  integer i;

  // PROFILE FIELDS
  wire [7:0] guard[0:3];
  wire [7:0] preamble[0:3];
  wire [7:0] delim[0:3];
  wire [7:0] reset_lead[0:3];
  wire [7:0] open_lead[0:3];
  wire [7:0] close_lag[0:3];

  genvar p;
  generate
    for (p = 0; p < 4; p = p + 1) begin : g_prf
      assign guard[p]      = profiles[p*64+0+:8];
      assign preamble[p]   = profiles[p*64+8+:8];
      assign delim[p]      = profiles[p*64+16+:8];
      assign reset_lead[p] = profiles[p*64+24+:8];
      assign open_lead[p]  = profiles[p*64+32+:8];
      assign close_lag[p]  = profiles[p*64+40+:8];
    end
  endgenerate

  // PROFILE RULE
  reg [9:0] ovh_reg                                                 [0:3];
  reg [8:0] gp_reg                                                  [0:3];
  reg [7:0] rl_min_reg;
  reg [7:0] ol_min_reg;
  reg [7:0] cl_min_reg;
  reg [7:0] del_min_reg;
  reg [8:0] gp_min_reg;
  reg [9:0] ovh_max_reg;
  reg [9:0] m_reg;  // smallest DELIM plus smallest GUARD + PREAMBLE
  reg       prf_fail_reg;
  reg [1:0] prf_idx_reg;

  reg [7:0] rl_min;
  reg [7:0] ol_min;
  reg [7:0] cl_min;
  reg [7:0] del_min;
  reg [8:0] gp_min;
  reg [9:0] ovh_mx;
  reg       prf_bad;
  reg [1:0] prf_first;

  always @(*) begin
    rl_min  = reset_lead[0];
    ol_min  = open_lead[0];
    cl_min  = close_lag[0];
    del_min = delim[0];
    gp_min  = gp_reg[0];
    ovh_mx  = ovh_reg[0];
    for (i = 1; i < 4; i = i + 1) begin
      if (reset_lead[i] < rl_min) rl_min = reset_lead[i];
      if (open_lead[i] < ol_min) ol_min = open_lead[i];
      if (close_lag[i] < cl_min) cl_min = close_lag[i];
      if (delim[i] < del_min) del_min = delim[i];
      if (gp_reg[i] < gp_min) gp_min = gp_reg[i];
      if (ovh_reg[i] > ovh_mx) ovh_mx = ovh_reg[i];
    end
  end

  // First profile under 4 words of overhead, else the first whose lead is M or more above the least.
  always @(*) begin
    prf_bad   = 1'b0;
    prf_first = 2'd0;
    for (i = 3; i >= 0; i = i - 1) begin
      if ({2'b00, reset_lead[i] - rl_min_reg} >= m_reg ||
          {2'b00, open_lead[i] - ol_min_reg} >= m_reg ||
          {2'b00, close_lag[i] - cl_min_reg} >= m_reg) begin
        prf_bad   = 1'b1;
        prf_first = i[1:0];
      end
    end
    for (i = 3; i >= 0; i = i - 1) begin
      if (ovh_reg[i] < 10'd4) begin
        prf_bad   = 1'b1;
        prf_first = i[1:0];
      end
    end
  end

  always @(posedge clk) begin
    case (state_reg)
      C_PRF0: begin
        for (i = 0; i < 4; i = i + 1) begin
          gp_reg[i]  <= {1'b0, guard[i]} + {1'b0, preamble[i]};
          ovh_reg[i] <= {2'b00, guard[i]} + {2'b00, preamble[i]} + {2'b00, delim[i]};
        end
      end
      C_PRF1: begin
        rl_min_reg  <= rl_min;
        ol_min_reg  <= ol_min;
        cl_min_reg  <= cl_min;
        del_min_reg <= del_min;
        gp_min_reg  <= gp_min;
        ovh_max_reg <= ovh_mx;
      end
      C_PRF2: begin
        m_reg <= {2'b00, del_min_reg} + {1'b0, gp_min_reg};
      end
      default: begin
      end
    endcase
  end

  always @(posedge clk) begin
    if (rst || start) begin
      prf_fail_reg <= 1'b0;
      prf_idx_reg  <= 2'd0;
    end else if (state_reg == C_PRF3) begin
      prf_fail_reg <= prf_bad;
      prf_idx_reg  <= prf_first;
    end
  end

  // MONITOR RULE
  // The arrival monitor learns a burst 17 bursts ahead of its lock open and
  // keeps it until its decision, so both spans are bounded in bursts of the
  // shortest length M + 1. A ranging window must close after its own answer.
  reg [7:0] rl_max_reg;
  reg [7:0] ol_max_reg;
  reg [7:0] cl_max_reg;
  reg mon_fail_reg;

  reg [7:0] rl_max;
  reg [7:0] ol_max;
  reg [7:0] cl_max;

  wire [10:0] mon_bursts = {1'b0, m_reg} + 11'd1;
  wire [15:0] mon_ahead = {8'd0, rl_max_reg} + 16'd32;
  wire [15:0] mon_ahead_limit = {1'b0, mon_bursts, 4'd0} + {8'd0, ol_min_reg};
  wire [15:0] mon_held = {8'd0, ol_max_reg} + {8'd0, cl_max_reg} + 16'd400;
  wire [15:0] mon_held_limit = {mon_bursts, 5'd0} + {2'b00, mon_bursts, 3'd0};
  wire [8:0] window_close = {1'b0, close_lag[0]};
  wire [8:0] window_answer = {1'b0, delim[0]} + 9'd8;
  wire        mon_bad = (mon_ahead > mon_ahead_limit) | (mon_held > mon_held_limit) |
      (window_close < window_answer);

  always @(*) begin
    rl_max = reset_lead[0];
    ol_max = open_lead[0];
    cl_max = close_lag[0];
    for (i = 1; i < 4; i = i + 1) begin
      if (reset_lead[i] > rl_max) rl_max = reset_lead[i];
      if (open_lead[i] > ol_max) ol_max = open_lead[i];
      if (close_lag[i] > cl_max) cl_max = close_lag[i];
    end
  end

  always @(posedge clk) begin
    if (state_reg == C_PRF1) begin
      rl_max_reg <= rl_max;
      ol_max_reg <= ol_max;
      cl_max_reg <= cl_max;
    end
  end

  always @(posedge clk) begin
    if (rst || start) mon_fail_reg <= 1'b0;
    else if (state_reg == C_PRF3) mon_fail_reg <= mon_bad;
  end

  // READ ISSUE
  assign onu_rd_en   = (state_reg == C_ONU) && (issue_reg < 11'd256);
  assign onu_rd_addr = issue_reg[`PK_ONU_W-1:0];
  assign sla_rd_en   = (state_reg == C_SLA) && !issue_reg[10];
  assign sla_rd_addr = issue_reg[`PK_ALLOC_W-1:0];

  // ONU PASS
  reg  [`PK_ONU_W-1:0] onu_ret_reg;
  reg                  o1_v_reg;
  reg  [`PK_ONU_W-1:0] o1_onu_reg;
  reg  [          1:0] o1_mode_reg;
  reg  [          9:0] o1_first_reg;
  reg  [          4:0] o1_count_reg;
  reg  [          1:0] o1_prof_reg;
  reg                  o2_v_reg;
  reg  [`PK_ONU_W-1:0] o2_onu_reg;
  reg                  o2_mode_bad_reg;
  reg                  o2_ranging_reg;
  reg                  o2_range_bad_reg;
  reg                  o2_mark_reg;
  reg  [          9:0] o2_first_reg;
  reg  [          4:0] o2_count_reg;
  reg  [          1:0] o2_prof_reg;
  reg                  o3_v_reg;
  reg  [`PK_ONU_W-1:0] o3_onu_reg;
  reg                  o3_range_bad_reg;
  reg                  o3_mark_reg;
  reg  [          9:0] o3_first_reg;
  reg  [          4:0] o3_count_reg;
  reg  [          1:0] o3_prof_reg;

  wire [         10:0] o1_end = {1'b0, o1_first_reg} + {6'd0, o1_count_reg};
  wire                 o1_on = (o1_mode_reg != `PK_MODE_OFF);
  wire                 o1_range_bad = o1_on && ((o1_count_reg > 5'd16) || (o1_end > 11'd1024));

  always @(posedge clk) begin
    if (rst || start) begin
      onu_ret_reg <= {`PK_ONU_W{1'b0}};
      o1_v_reg    <= 1'b0;
      o2_v_reg    <= 1'b0;
      o3_v_reg    <= 1'b0;
    end else begin
      if (onu_rd_valid && (state_reg == C_ONU)) onu_ret_reg <= onu_ret_reg + 1'b1;
      o1_v_reg <= onu_rd_valid && (state_reg == C_ONU);
      o2_v_reg <= o1_v_reg;
      o3_v_reg <= o2_v_reg;
    end
  end

  always @(posedge clk) begin
    o1_onu_reg       <= onu_ret_reg;
    o1_mode_reg      <= onu_rd_data[`PK_ONU_MODE];
    o1_first_reg     <= onu_rd_data[`PK_ONU_FIRST];
    o1_count_reg     <= onu_rd_data[`PK_ONU_COUNT];
    o1_prof_reg      <= onu_rd_data[`PK_ONU_PROF];
    o2_onu_reg       <= o1_onu_reg;
    o2_mode_bad_reg  <= (o1_mode_reg == 2'd3);
    o2_ranging_reg   <= (o1_mode_reg == `PK_MODE_RANGE);
    o2_range_bad_reg <= o1_range_bad;
    o2_mark_reg      <= o1_on && (o1_count_reg != 5'd0) && !o1_range_bad;
    o2_first_reg     <= o1_first_reg;
    o2_count_reg     <= o1_count_reg;
    o2_prof_reg      <= o1_prof_reg;
    o3_onu_reg       <= o2_onu_reg;
    o3_range_bad_reg <= o2_range_bad_reg;
    o3_mark_reg      <= o2_mark_reg;
    o3_first_reg     <= o2_first_reg;
    o3_count_reg     <= o2_count_reg;
    o3_prof_reg      <= o2_prof_reg;
  end

  // START MAP
  // Each allocation's entry says whether a marked ONU block begins there and whether a second one
  // does too, with the count, ONU and profile of the lower-numbered of them.
  localparam integer MAP_W = 17;
  localparam integer MAP_START = 16;
  localparam integer MAP_DUP = 15;

  reg smap_rd_en_reg;
  reg [9:0] smap_rd_addr_reg;
  reg sweep_busy_reg;
  reg [9:0] sweep_addr_reg;
  reg clear_en_reg;
  reg [9:0] clear_addr_reg;
  reg fw1_v_reg;
  reg [9:0] fw1_addr_reg;
  reg [MAP_W-1:0] fw1_data_reg;
  reg fw2_v_reg;
  reg [9:0] fw2_addr_reg;
  reg [MAP_W-1:0] fw2_data_reg;
  reg map_wr_en;
  reg [9:0] map_wr_addr;
  reg [MAP_W-1:0] map_wr_data;
  wire [MAP_W-1:0] map_rd_data;

  // The ONU pass reads an entry at o1 and writes it back at o3. The two writes before it in
  // flight are forwarded, because a read beside a write of the same entry returns no data.
  wire map_rd_en = o1_v_reg || smap_rd_en_reg;
  wire [9:0] map_rd_addr = o1_v_reg ? o1_first_reg : smap_rd_addr_reg;
  wire o3_write = o3_v_reg && o3_mark_reg;
  wire o3_fw1 = fw1_v_reg && (fw1_addr_reg == o3_first_reg);
  wire o3_fw2 = fw2_v_reg && (fw2_addr_reg == o3_first_reg);
  wire [MAP_W-1:0] o3_old = o3_fw1 ? fw1_data_reg : o3_fw2 ? fw2_data_reg : map_rd_data;
  wire o3_dup = o3_old[MAP_START];
  wire [    MAP_W-1:0] o3_entry = o3_dup ? {2'b11, o3_old[MAP_DUP-1:0]} :
      {2'b10, o3_count_reg, o3_onu_reg, o3_prof_reg};

  always @(posedge clk) begin
    if (rst || start) begin
      fw1_v_reg <= 1'b0;
      fw2_v_reg <= 1'b0;
    end else begin
      fw1_v_reg <= o3_write;
      fw2_v_reg <= fw1_v_reg;
    end
    fw1_addr_reg <= o3_first_reg;
    fw1_data_reg <= o3_entry;
    fw2_addr_reg <= fw1_addr_reg;
    fw2_data_reg <= fw1_data_reg;
  end

  // CLEARING
  // A sweep after reset zeroes the map. It ends with the table sweeps of pk_csr, so no check can
  // start before it. The SLA pass then clears each entry the cycle after reading it, which leaves
  // the map zero for the next check.
  always @(posedge clk) begin
    if (rst) begin
      sweep_busy_reg <= 1'b1;
      sweep_addr_reg <= 10'd0;
    end else if (sweep_busy_reg) begin
      sweep_busy_reg <= (sweep_addr_reg != LAST_ALLOC);
      sweep_addr_reg <= sweep_addr_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) clear_en_reg <= 1'b0;
    else clear_en_reg <= smap_rd_en_reg;
    clear_addr_reg <= smap_rd_addr_reg;
  end

  always @(*) begin
    map_wr_en   = 1'b0;
    map_wr_addr = o3_first_reg;
    map_wr_data = o3_entry;
    if (sweep_busy_reg) begin
      map_wr_en   = 1'b1;
      map_wr_addr = sweep_addr_reg;
      map_wr_data = {MAP_W{1'b0}};
    end else if (clear_en_reg) begin
      map_wr_en   = 1'b1;
      map_wr_addr = clear_addr_reg;
      map_wr_data = {MAP_W{1'b0}};
    end else if (o3_write) begin
      map_wr_en = 1'b1;
    end
  end

  pk_ram_1r1w #(
      .DEPTH(1024),
      .WIDTH(MAP_W)
  ) u_start_map (
      .clk    (clk),
      .wr_en  (map_wr_en),
      .wr_addr(map_wr_addr),
      .wr_data(map_wr_data),
      .rd_en  (map_rd_en),
      .rd_addr(map_rd_addr),
      .rd_data(map_rd_data)
  );

  // Read the map a cycle after the SLA entry so that both arrive together.
  always @(posedge clk) begin
    if (rst) smap_rd_en_reg <= 1'b0;
    else smap_rd_en_reg <= sla_rd_en;
    smap_rd_addr_reg <= sla_rd_addr;
  end

  // SLA PASS
  // The walk keeps the block reaching furthest so far. A block that begins before that end
  // overlaps it, so both ONUs are candidates for the refusal index.
  reg  [`PK_ALLOC_W-1:0] sla_ret_reg;
  reg  [           10:0] max_end_reg;
  reg  [  `PK_ONU_W-1:0] max_onu_reg;
  reg  [            1:0] max_prof_reg;

  wire [            4:0] sm_count = map_rd_data[14:10];
  wire [  `PK_ONU_W-1:0] sm_onu = map_rd_data[9:2];
  wire [            1:0] sm_prof = map_rd_data[1:0];
  wire                   walk_start = map_rd_data[MAP_START];
  wire                   walk_dup = map_rd_data[MAP_DUP];
  wire [           10:0] walk_end = {1'b0, sla_ret_reg} + {6'd0, sm_count};
  wire                   walk_inside = ({1'b0, sla_ret_reg} < max_end_reg);
  wire                   walk_own = walk_start || walk_inside;
  wire [  `PK_ONU_W-1:0] walk_onu = walk_start ? sm_onu : max_onu_reg;
  wire [            1:0] walk_prof = walk_start ? sm_prof : max_prof_reg;
  wire                   walk_overlap = walk_start && (walk_inside || walk_dup);
  wire                   sla_in = sla_rd_valid && (state_reg == C_SLA);

  always @(posedge clk) begin
    if (rst || start) begin
      sla_ret_reg  <= {`PK_ALLOC_W{1'b0}};
      max_end_reg  <= 11'd0;
      max_onu_reg  <= {`PK_ONU_W{1'b0}};
      max_prof_reg <= 2'd0;
    end else if (sla_in) begin
      sla_ret_reg <= sla_ret_reg + 1'b1;
      if (walk_start && (walk_end > max_end_reg)) begin
        max_end_reg  <= walk_end;
        max_onu_reg  <= sm_onu;
        max_prof_reg <= sm_prof;
      end
    end
  end

  reg                   w_v_reg;
  reg [`PK_ALLOC_W-1:0] w_a_reg;
  reg                   w_en_reg;
  reg [  `PK_ONU_W-1:0] w_field_reg;
  reg [ `PK_RATE_W-1:0] w_fixed_reg;
  reg [ `PK_RATE_W-1:0] w_assured_reg;
  reg [ `PK_MAXR_W-1:0] w_maxr_reg;
  reg                   w_own_reg;
  reg [  `PK_ONU_W-1:0] w_onu_reg;
  reg [            1:0] w_prof_reg;

  always @(posedge clk) begin
    if (rst || start) w_v_reg <= 1'b0;
    else w_v_reg <= sla_in;
    w_a_reg       <= sla_ret_reg;
    w_en_reg      <= sla_rd_data[`PK_SLA_EN];
    w_field_reg   <= sla_rd_data[`PK_SLA_ONU];
    w_fixed_reg   <= sla_rd_data[`PK_SLA_FIXED];
    w_assured_reg <= sla_rd_data[`PK_SLA_ASSURED];
    w_maxr_reg    <= sla_rd_data[`PK_SLA_MAXR];
    w_own_reg     <= walk_own;
    w_onu_reg     <= walk_onu;
    w_prof_reg    <= walk_prof;
  end

  wire                   w_aonu_bad = w_en_reg && !(w_own_reg && (w_onu_reg == w_field_reg));

  reg                    c1_v_reg;
  reg  [`PK_ALLOC_W-1:0] c1_a_reg;
  reg                    c1_en_reg;
  reg                    c1_ok_reg;
  reg  [           23:0] c1_fa_reg;
  reg  [           22:0] c1_maxr64_reg;
  reg  [  `PK_ONU_W-1:0] c1_onu_reg;
  reg  [            1:0] c1_prof_reg;

  always @(posedge clk) begin
    if (rst || start) c1_v_reg <= 1'b0;
    else c1_v_reg <= w_v_reg;
    c1_a_reg      <= w_a_reg;
    c1_en_reg     <= w_en_reg;
    c1_ok_reg     <= w_en_reg && !w_aonu_bad;
    c1_fa_reg     <= {1'b0, w_fixed_reg} + {1'b0, w_assured_reg};
    c1_maxr64_reg <= {w_maxr_reg, 6'd0};
    c1_onu_reg    <= w_onu_reg;
    c1_prof_reg   <= w_prof_reg;
  end

  wire                 c1_rate_bad = c1_v_reg && c1_en_reg && (c1_fa_reg > {1'b0, c1_maxr64_reg});
  wire                 c1_carries = c1_v_reg && c1_ok_reg && (c1_fa_reg != 24'd0);

  reg                  last_v_reg;
  reg  [`PK_ONU_W-1:0] last_onu_reg;
  reg                  c2_carries_reg;
  reg                  c2_new_reg;
  reg  [         18:0] c2_ceil_reg;
  reg  [          1:0] c2_prof_reg;
  /* verilator lint_off UNUSEDSIGNAL */  // the low bits fall off the division by 64
  wire [         24:0] c1_fa_up = {1'b0, c1_fa_reg} + 25'd63;
  /* verilator lint_on UNUSEDSIGNAL */

  // An admitted ONU's allocations are one contiguous block, so its overhead is counted on a change of ONU.
  always @(posedge clk) begin
    if (rst || start) begin
      last_v_reg     <= 1'b0;
      last_onu_reg   <= {`PK_ONU_W{1'b0}};
      c2_carries_reg <= 1'b0;
    end else begin
      c2_carries_reg <= c1_carries;
      if (c1_carries) begin
        last_v_reg   <= 1'b1;
        last_onu_reg <= c1_onu_reg;
      end
    end
    c2_new_reg  <= !last_v_reg || (last_onu_reg != c1_onu_reg);
    c2_ceil_reg <= c1_fa_up[24:6];
    c2_prof_reg <= c1_prof_reg;
  end

  reg [31:0] acc_rate_reg;
  reg [31:0] acc_ovh_reg;
  reg [10:0] rec_cnt_reg;

  always @(posedge clk) begin
    if (rst || start) begin
      acc_rate_reg <= 32'd0;
      acc_ovh_reg  <= 32'd0;
      rec_cnt_reg  <= 11'd0;
    end else if (c2_carries_reg) begin
      acc_rate_reg <= acc_rate_reg + {13'd0, c2_ceil_reg};
      if (c2_new_reg) acc_ovh_reg <= acc_ovh_reg + {22'd0, ovh_reg[c2_prof_reg]};
      rec_cnt_reg <= rec_cnt_reg + 1'b1;
    end
  end

  // FIRST FAILURES OF THE TABLE RULES
  reg mode_fail_reg;
  reg [`PK_ONU_W-1:0] mode_idx_reg;
  reg rng_fail_reg;
  reg [`PK_ONU_W-1:0] rng_idx_reg;
  reg aonu_fail_reg;
  reg [`PK_ALLOC_W-1:0] aonu_idx_reg;
  reg rate_fail_reg;
  reg [`PK_ALLOC_W-1:0] rate_idx_reg;
  reg ranging_seen_reg;
  reg [`PK_ONU_W-1:0] ranging_idx_reg;

  wire rng_hit_o3 = o3_v_reg && (o3_range_bad_reg || (o3_mark_reg && o3_dup));
  wire rng_hit_walk = sla_in && walk_overlap;
  wire [  `PK_ONU_W-1:0] walk_pair_min = (walk_inside && (max_onu_reg < sm_onu)) ? max_onu_reg : sm_onu;

  always @(posedge clk) begin
    if (rst || start) begin
      mode_fail_reg <= 1'b0;
      mode_idx_reg <= {`PK_ONU_W{1'b0}};
      rng_fail_reg <= 1'b0;
      rng_idx_reg <= {`PK_ONU_W{1'b0}};
      aonu_fail_reg <= 1'b0;
      aonu_idx_reg <= {`PK_ALLOC_W{1'b0}};
      rate_fail_reg <= 1'b0;
      rate_idx_reg <= {`PK_ALLOC_W{1'b0}};
      ranging_seen_reg <= 1'b0;
      ranging_idx_reg <= {`PK_ONU_W{1'b0}};
    end else begin
      if (o2_v_reg && o2_ranging_reg && !ranging_seen_reg) begin
        ranging_seen_reg <= 1'b1;
        ranging_idx_reg  <= o2_onu_reg;
      end
      if (o2_v_reg && o2_mode_bad_reg && !mode_fail_reg) begin
        mode_fail_reg <= 1'b1;
        mode_idx_reg  <= o2_onu_reg;
      end
      if (rng_hit_o3 && (!rng_fail_reg || (o3_onu_reg < rng_idx_reg))) begin
        rng_fail_reg <= 1'b1;
        rng_idx_reg  <= o3_onu_reg;
      end else if (rng_hit_walk && (!rng_fail_reg || (walk_pair_min < rng_idx_reg))) begin
        rng_fail_reg <= 1'b1;
        rng_idx_reg  <= walk_pair_min;
      end
      if (w_v_reg && w_aonu_bad && !aonu_fail_reg) begin
        aonu_fail_reg <= 1'b1;
        aonu_idx_reg  <= w_a_reg;
      end
      if (c1_rate_bad && !rate_fail_reg) begin
        rate_fail_reg <= 1'b1;
        rate_idx_reg  <= c1_a_reg;
      end
    end
  end

  // PINNED SLOT FIELDS
  wire [`PK_WORD_W-1:0] pin_offset[0:31];
  wire [`PK_WORD_W-1:0] pin_size[0:31];
  wire [`PK_ALLOC_W-1:0] pin_alloc[0:31];
  wire [31:0] pin_en;

  genvar s;
  generate
    for (s = 0; s < 32; s = s + 1) begin : g_pin
      assign pin_offset[s] = pinned[s*64+0+:17];
      assign pin_en[s]     = pinned[s*64+31];
      assign pin_size[s]   = pinned[s*64+32+:17];
      assign pin_alloc[s]  = pinned[s*64+52+:10];
    end
  endgenerate

  // Allocation enable and ONU profile of each slot, taken as the SLA pass goes by.
  reg [31:0] pin_alloc_en_reg;
  reg [1:0] pin_prof_reg[0:31];
  reg [`PK_ONU_W-1:0] pin_onu_reg[0:31];

  always @(posedge clk) begin
    for (i = 0; i < 32; i = i + 1) begin
      if (w_v_reg && (w_a_reg == pin_alloc[i])) begin
        pin_alloc_en_reg[i] <= w_en_reg;
        pin_prof_reg[i]     <= w_prof_reg;
        pin_onu_reg[i]      <= w_field_reg;
      end
    end
  end

  generate
    for (s = 0; s < 32; s = s + 1) begin : g_pin_out
      assign pin_onu[s*`PK_ONU_W+:`PK_ONU_W] = pin_onu_reg[s];
      assign pin_prof[s*2+:2]                = pin_prof_reg[s];
    end
  endgenerate

  // PIN PASS
  // The same pipeline runs twice: over the slots in slot order for the sums and ranks, then over
  // them in OFFSET order for the overlap test.
  wire        pin_pass = (state_reg == C_PIN);
  wire        ovl_pass = (state_reg == C_OVL);

  reg         ord_v_reg;
  reg  [ 4:0] ord_pos_reg;
  reg  [ 4:0] ord_slot_reg;
  reg  [ 4:0] order_reg                                                      [0:31];

  wire [ 4:0] pin_step = ovl_pass ? ord_slot_reg : issue_reg[4:0];
  wire [ 4:0] pin_pos = ovl_pass ? ord_pos_reg : issue_reg[4:0];
  wire        pin_issue = ovl_pass ? ord_v_reg : (pin_pass && !issue_reg[5]);

  reg         p1_v_reg;
  reg  [ 4:0] p1_s_reg;
  reg  [ 4:0] p1_pos_reg;
  reg         p1_en_reg;
  reg         p1_alloc_en_reg;
  reg  [16:0] p1_off_reg;
  reg  [17:0] p1_len_reg;
  reg         p2_v_reg;
  reg  [ 4:0] p2_s_reg;
  reg         p2_en_reg;
  reg         p2_alloc_en_reg;
  reg  [18:0] p2_end_reg;
  reg  [31:0] acc_pin_reg;
  reg  [ 5:0] pin_cnt_reg;
  reg         pfr_fail_reg;
  reg  [ 4:0] pfr_idx_reg;

  always @(posedge clk) begin
    if (rst || start) begin
      ord_v_reg <= 1'b0;
      p1_v_reg  <= 1'b0;
      p2_v_reg  <= 1'b0;
    end else begin
      ord_v_reg <= ovl_pass && !issue_reg[5];
      p1_v_reg  <= pin_issue;
      p2_v_reg  <= p1_v_reg;
    end
    ord_pos_reg     <= issue_reg[4:0];
    ord_slot_reg    <= order_reg[issue_reg[4:0]];
    p1_s_reg        <= pin_step;
    p1_pos_reg      <= pin_pos;
    p1_en_reg       <= pin_en[pin_step];
    p1_alloc_en_reg <= pin_alloc_en_reg[pin_step];
    p1_off_reg      <= pin_offset[pin_step];
    p1_len_reg      <= {8'd0, ovh_reg[pin_prof_reg[pin_step]]} + {1'b0, pin_size[pin_step]};
    p2_s_reg        <= p1_s_reg;
    p2_en_reg       <= p1_en_reg;
    p2_alloc_en_reg <= p1_alloc_en_reg;
    p2_end_reg      <= {2'b00, p1_off_reg} + {1'b0, p1_len_reg};
  end

  always @(posedge clk) begin
    if (rst || start) begin
      acc_pin_reg  <= 32'd0;
      pin_cnt_reg  <= 6'd0;
      pfr_fail_reg <= 1'b0;
      pfr_idx_reg  <= 5'd0;
    end else if (pin_pass) begin
      if (p1_v_reg && p1_en_reg) begin
        acc_pin_reg <= acc_pin_reg + {14'd0, p1_len_reg};
        pin_cnt_reg <= pin_cnt_reg + 1'b1;
      end
      if (p2_v_reg && p2_en_reg && !pfr_fail_reg &&
          ((p2_end_reg > FRAME_END) || !p2_alloc_en_reg)) begin
        pfr_fail_reg <= 1'b1;
        pfr_idx_reg  <= p2_s_reg;
      end
    end
  end

  // PIN RANK
  // A slot's rank is the number of slots ahead of it by {disabled, OFFSET}, ties by slot number.
  // Each slot of the pin pass is compared with all 32 at once.
  reg [4:0] rank_reg[0:31];
  reg [31:0] ahead_vec;
  wire [17:0] p1_key = {!p1_en_reg, p1_off_reg};

  always @(*) begin
    for (i = 0; i < 32; i = i + 1) begin
      ahead_vec[i] = (p1_key < {!pin_en[i], pin_offset[i]}) ||
                     ((p1_key == {!pin_en[i], pin_offset[i]}) && (p1_s_reg < i[4:0]));
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < 32; i = i + 1) begin
      if (rst || start) rank_reg[i] <= 5'd0;
      else if (pin_pass && p1_v_reg && ahead_vec[i]) rank_reg[i] <= rank_reg[i] + 1'b1;
    end
  end

  // PIN ORDER
  // The ranks are a permutation, so one slot a cycle fills every entry.
  wire [4:0] sort_slot = issue_reg[4:0];

  always @(posedge clk) begin
    if (state_reg == C_SORT) order_reg[rank_reg[sort_slot]] <= sort_slot;
  end

  // PIN OVERLAP
  // In OFFSET order a burst overlaps an earlier one exactly when it begins before the end of the
  // burst just ahead of it, which is in p2 while the burst is in p1.
  reg ovl_fail_reg;
  reg [4:0] ovl_idx_reg;
  wire       ovl_hit = ovl_pass && p1_v_reg && (p1_pos_reg != 5'd0) &&
      ({1'b0, p1_pos_reg} < pin_cnt_reg) && (p2_end_reg > {2'b00, p1_off_reg});

  always @(posedge clk) begin
    if (rst || start) begin
      ovl_fail_reg <= 1'b0;
      ovl_idx_reg  <= 5'd0;
    end else if (ovl_hit && !ovl_fail_reg) begin
      ovl_fail_reg <= 1'b1;
      ovl_idx_reg  <= p1_s_reg;
    end
  end

  // TIMELINE
  reg  [17:0] al_reg;  // T_EQ + TX_LATENCY
  reg  [17:0] span_reg;
  reg         span_neg_reg;
  reg  [18:0] d3_reg;
  reg  [19:0] z_reg;
  reg         tl_fail_reg;
  wire [17:0] span = {1'b0, deadline} - {1'b0, cutoff};

  // ABORT_LEAD <= 200,000 - 1.5 x DEADLINE - 1 is tested as 2 x ABORT_LEAD + 3 x DEADLINE <= 399,998.
  always @(posedge clk) begin
    if (rst || start) begin
      tl_fail_reg <= 1'b0;
    end else begin
      case (state_reg)
        C_TIME0: begin
          al_reg       <= {1'b0, t_eq} + {2'b00, tx_latency};
          span_reg     <= span;
          span_neg_reg <= (deadline < cutoff);
          d3_reg       <= {2'b00, deadline} + {1'b0, deadline, 1'b0};
        end
        C_TIME1: begin
          z_reg <= {1'b0, al_reg, 1'b0} + {1'b0, d3_reg};
          tl_fail_reg <= span_neg_reg || (span_reg < 18'd6000) ||
                         (deadline > 17'd64000) || (al_reg < 18'd1280);
        end
        C_TIME2: begin
          if (z_reg > 20'd399998) tl_fail_reg <= 1'b1;
        end
        default: begin
        end
      endcase
    end
  end

  // RANGING WINDOW FIT
  // The placement of pk_range for a ranging window of profile 0, from the
  // shadow values. Without it an ONU in MODE 1 would wait for ever.
  reg [17:0] rf_ew_reg;
  reg [10:0] rf_burst_reg;
  reg [19:0] rf_len_reg;
  reg [18:0] rf_ewb_reg;
  reg [18:0] rf_qwe_reg;
  reg rf_fail_reg;
  /* verilator lint_off UNUSEDSIGNAL */  // the low bits fall off the division by 32
  wire [22:0] rf_eqd_round = {1'b0, eqd_max} + 23'd31;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [19:0] rf_qw = {3'd0, qw_allow};
  wire rf_one = (rf_len_reg <= rf_qw);
  wire rf_straddle = ({2'b00, rf_ew_reg} < rf_qw) && (rf_qw < {1'b0, rf_ewb_reg});
  wire        rf_two = (rf_len_reg <= {rf_qw[18:0], 1'b0}) && (rf_len_reg <= {1'b0, FRAME_END}) &&
      !(rf_straddle && (rf_len_reg > {1'b0, rf_qwe_reg}));

  always @(posedge clk) begin
    if (rst || start) begin
      rf_fail_reg <= 1'b0;
    end else begin
      case (state_reg)
        C_TIME0: begin
          rf_ew_reg    <= rf_eqd_round[22:5];
          rf_burst_reg <= {1'b0, ovh_reg[0]} + 11'd8;
        end
        C_TIME1: begin
          rf_len_reg <= {2'b00, rf_ew_reg} + {4'd0, resp_time} + {9'd0, rf_burst_reg};
          rf_ewb_reg <= {1'b0, rf_ew_reg} + {8'd0, rf_burst_reg};
          rf_qwe_reg <= {1'b0, rf_ew_reg} + {2'b00, qw_allow};
        end
        C_TIME2: begin
          rf_fail_reg <= ranging_seen_reg && !rf_one && !rf_two;
        end
        default: begin
        end
      endcase
    end
  end

  // ADMISSION AND RECORDS
  reg  [31:0] acc_split_reg;
  reg  [31:0] acc_poll_reg;
  reg  [ 6:0] split_left_reg;
  reg  [ 7:0] poll_left_reg;
  reg  [16:0] ovh_poll_reg;
  reg  [31:0] sum_a_reg;
  reg  [31:0] sum_b_reg;
  reg  [31:0] sum_c_reg;
  reg  [11:0] rec_sum_reg;
  reg         adm_fail_reg;
  reg         rec_fail_reg;
  wire        sum_loops_done = (split_left_reg == 7'd0) && (poll_left_reg == 8'd0);

  always @(posedge clk) begin
    if (rst || start) begin
      acc_split_reg  <= 32'd0;
      acc_poll_reg   <= 32'd0;
      split_left_reg <= 7'd0;
      poll_left_reg  <= 8'd0;
      adm_fail_reg   <= 1'b0;
      rec_fail_reg   <= 1'b0;
    end else begin
      case (state_reg)
        C_TIME2: begin
          split_left_reg <= {1'b0, pin_cnt_reg} + 7'd1;
          poll_left_reg  <= poll_limit;
          ovh_poll_reg   <= {1'b0, poll_words} + {7'd0, ovh_max_reg};
        end
        C_SUM0: begin
          if (split_left_reg != 7'd0) begin
            acc_split_reg  <= acc_split_reg + {22'd0, ovh_max_reg};
            split_left_reg <= split_left_reg - 1'b1;
          end
          if (poll_left_reg != 8'd0) begin
            acc_poll_reg  <= acc_poll_reg + {15'd0, ovh_poll_reg};
            poll_left_reg <= poll_left_reg - 1'b1;
          end
        end
        C_SUM1: begin
          sum_a_reg   <= acc_rate_reg + acc_ovh_reg;
          sum_b_reg   <= acc_pin_reg + acc_split_reg;
          sum_c_reg   <= acc_poll_reg + {15'd0, qw_allow};
          rec_sum_reg <= {1'b0, rec_cnt_reg} + {5'd0, pin_cnt_reg, 1'b1};
        end
        C_SUM2: begin
          sum_a_reg   <= sum_a_reg + sum_b_reg;
          rec_sum_reg <= rec_sum_reg + {4'd0, poll_limit};
        end
        C_SUM3: begin
          sum_a_reg <= sum_a_reg + sum_c_reg;
          rec_fail_reg <= (rec_sum_reg > 12'd512);
        end
        C_SUM4: begin
          adm_fail_reg <= (sum_a_reg > FRAME_WORDS);
        end
        default: begin
        end
      endcase
    end
  end

  // SEQUENCE

  always @(posedge clk) begin
    if (rst) begin
      state_reg <= C_IDLE;
      issue_reg <= 11'd0;
      drain_reg <= 4'd0;
    end else begin
      case (state_reg)
        C_IDLE: begin
          if (start) state_reg <= C_PRF0;
        end
        C_PRF0:  state_reg <= C_PRF1;
        C_PRF1:  state_reg <= C_PRF2;
        C_PRF2:  state_reg <= C_PRF3;
        C_PRF3: begin
          state_reg <= C_ONU;
          issue_reg <= 11'd0;
          drain_reg <= 4'd0;
        end
        C_ONU: begin
          if (issue_reg < 11'd256) issue_reg <= issue_reg + 1'b1;
          else if (drain_reg != DRAIN) drain_reg <= drain_reg + 1'b1;
          else begin
            state_reg <= C_SLA;
            issue_reg <= 11'd0;
            drain_reg <= 4'd0;
          end
        end
        C_SLA: begin
          if (!issue_reg[10]) issue_reg <= issue_reg + 1'b1;
          else if (drain_reg != DRAIN) drain_reg <= drain_reg + 1'b1;
          else begin
            state_reg <= C_PIN;
            issue_reg <= 11'd0;
            drain_reg <= 4'd0;
          end
        end
        C_PIN: begin
          if (!issue_reg[5]) issue_reg <= issue_reg + 1'b1;
          else if (drain_reg != 4'd3) drain_reg <= drain_reg + 1'b1;
          else begin
            state_reg <= C_SORT;
            issue_reg <= 11'd0;
          end
        end
        C_SORT: begin
          issue_reg <= issue_reg + 1'b1;
          drain_reg <= 4'd0;
          if (issue_reg[4:0] == 5'd31) begin
            state_reg <= C_OVL;
            issue_reg <= 11'd0;
          end
        end
        C_OVL: begin
          if (!issue_reg[5]) issue_reg <= issue_reg + 1'b1;
          else if (drain_reg != OVL_DRAIN) drain_reg <= drain_reg + 1'b1;
          else state_reg <= C_TIME0;
        end
        C_TIME0: state_reg <= C_TIME1;
        C_TIME1: state_reg <= C_TIME2;
        C_TIME2: state_reg <= C_SUM0;
        C_SUM0: begin
          if (sum_loops_done) state_reg <= C_SUM1;
        end
        C_SUM1:  state_reg <= C_SUM2;
        C_SUM2:  state_reg <= C_SUM3;
        C_SUM3:  state_reg <= C_SUM4;
        C_SUM4:  state_reg <= C_END;
        default: state_reg <= C_IDLE;
      endcase
    end
  end

  // VERDICT
  reg       pass_reg;
  reg [3:0] reason_reg;
  reg [9:0] index_reg;
  reg       done_reg;
  reg [3:0] verdict;

  always @(*) begin
    verdict = `PK_RSN_NONE;
    if (mode_fail_reg) verdict = `PK_RSN_MODE;
    else if (rng_fail_reg) verdict = `PK_RSN_ALLOC_RANGE;
    else if (aonu_fail_reg) verdict = `PK_RSN_ALLOC_ONU;
    else if (rate_fail_reg) verdict = `PK_RSN_RATE;
    else if (prf_fail_reg) verdict = `PK_RSN_PROFILE;
    else if (mon_fail_reg) verdict = `PK_RSN_MONITOR;
    else if (pfr_fail_reg) verdict = `PK_RSN_PIN_FRAME;
    else if (ovl_fail_reg) verdict = `PK_RSN_PIN_OVERLAP;
    else if (tl_fail_reg) verdict = `PK_RSN_TIMELINE;
    else if (adm_fail_reg) verdict = `PK_RSN_ADMISSION;
    else if (rec_fail_reg) verdict = `PK_RSN_RECORDS;
    else if (rf_fail_reg) verdict = `PK_RSN_RANGE_FIT;
  end

  always @(posedge clk) begin
    if (rst) begin
      done_reg   <= 1'b0;
      pass_reg   <= 1'b0;
      reason_reg <= `PK_RSN_NONE;
      index_reg  <= 10'd0;
    end else begin
      done_reg <= (state_reg == C_END);
      if (state_reg == C_END) begin
        pass_reg   <= (verdict == `PK_RSN_NONE);
        reason_reg <= verdict;
        if (mode_fail_reg) index_reg <= {2'b00, mode_idx_reg};
        else if (rng_fail_reg) index_reg <= {2'b00, rng_idx_reg};
        else if (aonu_fail_reg) index_reg <= aonu_idx_reg;
        else if (rate_fail_reg) index_reg <= rate_idx_reg;
        else if (prf_fail_reg) index_reg <= {8'd0, prf_idx_reg};
        else if (mon_fail_reg) index_reg <= 10'd0;
        else if (pfr_fail_reg) index_reg <= {5'd0, pfr_idx_reg};
        else if (ovl_fail_reg) index_reg <= {5'd0, ovl_idx_reg};
        else if (!tl_fail_reg && !adm_fail_reg && !rec_fail_reg && rf_fail_reg)
          index_reg <= {2'b00, ranging_idx_reg};
        else index_reg <= 10'd0;
      end
    end
  end

  // RESULTS
  genvar k;
  generate
    for (k = 0; k < 32; k = k + 1) begin : g_order
      assign pin_order[k*5+:5] = order_reg[k];
    end
  endgenerate

  assign busy       = (state_reg != C_IDLE) || done_reg;
  assign done       = done_reg;
  assign pass       = pass_reg;
  assign reason     = reason_reg;
  assign index      = index_reg;
  assign pin_count  = pin_cnt_reg;
  assign ovh_max    = ovh_max_reg;
  assign abort_lead = al_reg;

endmodule
