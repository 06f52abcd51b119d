// ONU and SLA table rules of the commit check, with the start map of the ONU blocks.
`include "pk_defs.vh"

/* verilator lint_off UNUSEDSIGNAL */  // the rules read only some fields of an entry
module pk_csr_check_table (
    input  wire                   clk,
    input  wire                   rst,
    input  wire                   start,
    input  wire                   onu_pass,
    input  wire                   sla_pass,
    input  wire [           39:0] overhead,
    input  wire                   onu_rd_valid,
    input  wire [           63:0] onu_rd_data,
    input  wire                   sla_rd_en,
    input  wire [`PK_ALLOC_W-1:0] sla_rd_addr,
    input  wire                   sla_rd_valid,
    input  wire [          127:0] sla_rd_data,
    output wire                   mode_fail,
    output wire [  `PK_ONU_W-1:0] mode_index,
    output wire                   range_fail,
    output wire [  `PK_ONU_W-1:0] range_index,
    output wire                   aonu_fail,
    output wire [`PK_ALLOC_W-1:0] aonu_index,
    output wire                   rate_fail,
    output wire [`PK_ALLOC_W-1:0] rate_index,
    output wire                   ranging_seen,
    output wire [  `PK_ONU_W-1:0] ranging_index,
    output wire [           31:0] acc_rate,
    output wire [           31:0] acc_ovh,
    output wire [           10:0] rec_count,
    output wire                   entry_valid,
    output wire [`PK_ALLOC_W-1:0] entry_alloc,
    output wire                   entry_en,
    output wire [  `PK_ONU_W-1:0] entry_onu,
    output wire [            1:0] entry_prof
);
  /* verilator lint_on UNUSEDSIGNAL */

  localparam [9:0] LAST_ALLOC = 10'd1023;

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
      if (onu_rd_valid && onu_pass) onu_ret_reg <= onu_ret_reg + 1'b1;
      o1_v_reg <= onu_rd_valid && onu_pass;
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
  // does too, with the count, ONU and profile of the longest of them (the lowest ONU on equal
  // counts). The walk must see the furthest end of the blocks that begin there.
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

  // Each forwarding source is compared with the count ahead of the mux, so the compare runs beside
  // the mux and not after it.
  wire o3_longer_rd = (o3_count_reg > map_rd_data[14:10]);
  wire o3_longer_fw1 = (o3_count_reg > fw1_data_reg[14:10]);
  wire o3_longer_fw2 = (o3_count_reg > fw2_data_reg[14:10]);
  wire o3_longer = o3_fw1 ? o3_longer_fw1 : o3_fw2 ? o3_longer_fw2 : o3_longer_rd;
  wire o3_keep = o3_dup && !o3_longer;
  wire [    MAP_W-1:0] o3_entry = o3_keep ? {2'b11, o3_old[MAP_DUP-1:0]} :
      {1'b1, o3_dup, o3_count_reg, o3_onu_reg, o3_prof_reg};

  // An ONU whose block shares its FIRST with a later one is taken from the old entry a cycle later.
  // The first ONU to write an entry is the lowest there, and its entry is the old one at the second
  // write.
  reg o4_dup_reg;
  reg [`PK_ONU_W-1:0] o4_onu_reg;

  always @(posedge clk) begin
    if (rst || start) o4_dup_reg <= 1'b0;
    else o4_dup_reg <= o3_write && o3_dup;
    o4_onu_reg <= o3_old[9:2];
  end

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
  wire                   sla_in = sla_rd_valid && sla_pass;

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
      if (c2_new_reg) acc_ovh_reg <= acc_ovh_reg + {22'd0, overhead[c2_prof_reg*10+:10]};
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

  wire rng_hit_o3 = o3_v_reg && o3_range_bad_reg;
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
      // The old ONU at o4 is below the ONU at o3, so it goes first.
      if (o4_dup_reg && (!rng_fail_reg || (o4_onu_reg < rng_idx_reg))) begin
        rng_fail_reg <= 1'b1;
        rng_idx_reg  <= o4_onu_reg;
      end else if (rng_hit_o3 && (!rng_fail_reg || (o3_onu_reg < rng_idx_reg))) begin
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

  // RESULTS
  assign mode_fail     = mode_fail_reg;
  assign mode_index    = mode_idx_reg;
  assign range_fail    = rng_fail_reg;
  assign range_index   = rng_idx_reg;
  assign aonu_fail     = aonu_fail_reg;
  assign aonu_index    = aonu_idx_reg;
  assign rate_fail     = rate_fail_reg;
  assign rate_index    = rate_idx_reg;
  assign ranging_seen  = ranging_seen_reg;
  assign ranging_index = ranging_idx_reg;
  assign acc_rate      = acc_rate_reg;
  assign acc_ovh       = acc_ovh_reg;
  assign rec_count     = rec_cnt_reg;

  // SLA ENTRIES FOR THE PINNED SLOTS
  assign entry_valid   = w_v_reg;
  assign entry_alloc   = w_a_reg;
  assign entry_en      = w_en_reg;
  assign entry_onu     = w_field_reg;
  assign entry_prof    = w_prof_reg;

endmodule
