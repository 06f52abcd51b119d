// Advance-notice store and the pinned grants of each planned frame.
`include "pk_defs.vh"

module pk_notice (
    input  wire                      clk,
    input  wire                      rst,
    input  wire                      sys_ready,
    output wire                      notice_init_done,
    input  wire                      s_ntc_tvalid,
    output wire                      s_ntc_tready,
    input  wire [  `PK_STREAM_W-1:0] s_ntc_tdata,
    input  wire [   `PK_FRAME_W-1:0] tb_frame,
    input  wire                      tb_cutoff,
    input  wire                      tb_cutoff_soon,
    input  wire                      tb_cutoff_taken,
    input  wire                      cutoff_drop,
    input  wire [            2047:0] cfg_pinned,
    input  wire [             159:0] cfg_pin_order,
    input  wire [             255:0] cfg_pin_onu,
    input  wire [              63:0] cfg_pin_prof,
    input  wire [   `PK_NUM_ONU-1:0] grant_en,
    output wire                      pin_valid,
    input  wire                      pin_ready,
    output wire [    `PK_WORD_W-1:0] pin_offset,
    output wire [   `PK_GRANT_W-1:0] pin_words,
    output wire [   `PK_ALLOC_W-1:0] pin_alloc,
    output wire [     `PK_ONU_W-1:0] pin_onu,
    output wire [    `PK_PROF_W-1:0] pin_prof,
    output wire                      pin_last,
    output wire                      ev_ntc_accepted,
    output wire [`PK_NTC_MISS_N-1:0] ev_ntc_miss
);

  localparam [4:0] RO_LAST = 5'd31;
  localparam [`PK_NTC_DEMAND_W-1:0] DEMAND_MAX = {`PK_NTC_DEMAND_W{1'b1}};

  // RAM SWEEP
  reg [`PK_NTC_CELL_AW-1:0] init_addr_reg;
  reg init_done_reg;

  always @(posedge clk) begin
    if (rst) begin
      init_addr_reg <= {`PK_NTC_CELL_AW{1'b0}};
      init_done_reg <= 1'b0;
    end else if (!init_done_reg) begin
      init_addr_reg <= init_addr_reg + 1'b1;
      init_done_reg <= (init_addr_reg == {`PK_NTC_CELL_AW{1'b1}});
    end
  end

  assign notice_init_done = init_done_reg;

  // READ-OUT SEQUENCE
  wire ro_start = tb_cutoff && init_done_reg;

  // The 32 read-out steps take the acceptance slot of the cutoff cycle and the
  // 31 after it, so they follow every earlier notice down the same pipeline.
  reg ro_active_reg;
  reg [4:0] ro_count_reg;
  reg [`PK_NTC_TAG_W-1:0] run_tag_reg;

  always @(posedge clk) begin
    if (rst) begin
      ro_active_reg <= 1'b0;
      ro_count_reg  <= 5'd0;
    end else if (ro_start) begin
      ro_active_reg <= 1'b1;
      ro_count_reg  <= 5'd1;
    end else if (ro_active_reg) begin
      ro_count_reg <= ro_count_reg + 1'b1;
      if (ro_count_reg == RO_LAST) begin
        ro_active_reg <= 1'b0;
      end
    end
  end

  // Each step carries its tag, so the steps of a read-out that a cutoff cuts
  // short still read their own row.
  wire [`PK_NTC_TAG_W-1:0] ro_tag = tb_frame[`PK_NTC_TAG_W-1:0] + 5'd2;

  always @(posedge clk) begin
    if (tb_cutoff) begin
      run_tag_reg <= ro_tag;
    end
  end

  wire ro_step = ro_start || ro_active_reg;
  wire [4:0] ro_index = tb_cutoff ? 5'd0 : ro_count_reg;

  // The cutoff of this cycle comes as tb_cutoff_soon, which pk_tbase
  // registered a cycle ahead, so ready is an AND of flops and no compare
  // reaches the port.
  assign s_ntc_tready = sys_ready && init_done_reg && !tb_cutoff_soon && !ro_active_reg;

  // STAGE A: ACCEPT
  wire accept = s_ntc_tvalid && s_ntc_tready;
  wire past_cutoff = tb_cutoff_taken;

  reg a_valid_reg;
  reg a_ro_reg;
  reg a_cut_reg;  // step 0 of a read-out, or the cutoff of a sweep
  reg a_sweep_reg;
  reg a_last_reg;
  reg [`PK_PIN_W-1:0] a_slot_reg;
  reg [`PK_STREAM_W-1:0] a_data_reg;
  reg [`PK_FR16_W-1:0] a_open_reg;
  reg [`PK_NTC_TAG_W-1:0] a_ro_tag_reg;
  reg ev_accepted_reg;

  always @(posedge clk) begin
    if (rst) begin
      a_valid_reg <= 1'b0;
      a_ro_reg <= 1'b0;
      a_cut_reg <= 1'b0;
      a_sweep_reg <= 1'b0;
      ev_accepted_reg <= 1'b0;
    end else begin
      a_valid_reg <= accept;
      a_ro_reg <= ro_step;
      // A cutoff inside the sweep reads nothing and gives the end beat alone.
      a_cut_reg <= tb_cutoff;
      a_sweep_reg <= tb_cutoff && !init_done_reg;
      ev_accepted_reg <= accept;
    end
  end

  assign ev_ntc_accepted = ev_accepted_reg;

  always @(posedge clk) begin
    a_last_reg   <= (ro_index == RO_LAST);
    a_slot_reg   <= cfg_pin_order[ro_index*`PK_PIN_W+:`PK_PIN_W];
    a_data_reg   <= s_ntc_tdata;
    a_open_reg   <= tb_frame[`PK_FR16_W-1:0] + (past_cutoff ? 16'd3 : 16'd2);
    a_ro_tag_reg <= tb_cutoff ? ro_tag : run_tag_reg;
  end

  // STAGE B: SLOT MATCH AND DISTANCE
  wire [`PK_ALLOC_ID_W-1:0] a_alloc_id = a_data_reg[`PK_NTC_ALLOC];
  wire [`PK_FR16_W-1:0] a_dist = a_data_reg[`PK_NTC_FRAME] - a_open_reg;

  reg b_valid_reg;
  reg b_ro_reg;
  reg b_cut_reg;
  reg b_sweep_reg;
  reg b_drop_reg;  // the list before this cutoff's is dropped
  reg b_last_reg;
  reg [`PK_PIN_W-1:0] b_slot_reg;
  reg [`PK_NUM_PINNED-1:0] b_match_reg;
  reg b_bad_reg;
  reg b_late_reg;
  reg b_beyond_reg;
  reg [`PK_NTC_TAG_W-1:0] b_tag_reg;
  reg [`PK_ALLOC_W-1:0] b_alloc_reg;
  reg [`PK_NTC_DEMAND_W-1:0] b_demand_reg;

  integer s;
  always @(posedge clk) begin
    for (s = 0; s < `PK_NUM_PINNED; s = s + 1) begin
      b_match_reg[s] <= cfg_pinned[s*64+`PK_PIN_EN] &&
                        (cfg_pinned[s*64+52+:`PK_ALLOC_W] == a_alloc_id[`PK_ALLOC_W-1:0]);
    end
    b_bad_reg <= ((a_data_reg & `PK_NTC_RSVD_MASK) != 64'd0) ||
                 (a_alloc_id[`PK_ALLOC_ID_W-1:`PK_ALLOC_W] != 2'd0);
    b_late_reg <= a_dist[`PK_FR16_W-1];
    b_beyond_reg <= !a_dist[`PK_FR16_W-1] && (a_dist[`PK_FR16_W-2:`PK_NTC_ROW_W] != 11'd0);
    b_tag_reg <= a_ro_reg ? a_ro_tag_reg : a_data_reg[16+:`PK_NTC_TAG_W];
    b_alloc_reg <= a_alloc_id[`PK_ALLOC_W-1:0];
    b_demand_reg <= a_data_reg[`PK_NTC_DEMAND];
    b_slot_reg <= a_slot_reg;
    // A cutoff during a read-out ends that read-out at the step in stage A.
    b_last_reg <= a_last_reg || tb_cutoff;
  end

  always @(posedge clk) begin
    if (rst) begin
      b_valid_reg <= 1'b0;
      b_ro_reg <= 1'b0;
      b_cut_reg <= 1'b0;
      b_sweep_reg <= 1'b0;
      b_drop_reg <= 1'b0;
    end else begin
      b_valid_reg <= a_valid_reg;
      b_ro_reg <= a_ro_reg;
      b_cut_reg <= a_cut_reg;
      b_sweep_reg <= a_sweep_reg;
      b_drop_reg <= a_cut_reg && cutoff_drop;
    end
  end

  // STAGE C: CLASSIFY AND ISSUE
  reg [`PK_PIN_W-1:0] b_owner;
  integer k;
  always @(*) begin
    b_owner = {`PK_PIN_W{1'b0}};
    for (k = `PK_NUM_PINNED - 1; k >= 0; k = k - 1) begin
      if (b_match_reg[k]) begin
        b_owner = k[`PK_PIN_W-1:0];
      end
    end
  end

  wire b_no_slot = b_bad_reg || (b_match_reg == {`PK_NUM_PINNED{1'b0}});
  wire b_late = b_late_reg;
  wire b_beyond = b_beyond_reg;
  wire b_store = b_valid_reg && !b_no_slot && !b_late && !b_beyond;
  wire [`PK_PIN_W-1:0] c_slot = b_ro_reg ? b_slot_reg : b_owner;

  reg i_valid_reg;
  reg i_ro_reg;
  reg i_cut_reg;
  reg i_sweep_reg;
  reg i_drop_reg;
  reg i_last_reg;
  reg [`PK_NTC_CELL_AW-1:0] i_addr_reg;
  reg [`PK_NTC_TAG_W-1:0] i_tag_reg;
  reg [`PK_ALLOC_W-1:0] i_alloc_reg;
  reg [`PK_NTC_DEMAND_W-1:0] i_demand_reg;
  reg [`PK_ONU_W-1:0] i_onu_reg;
  reg [2:0] c_miss_reg;  // late, beyond the horizon, no slot

  always @(posedge clk) begin
    if (rst) begin
      i_valid_reg <= 1'b0;
      i_ro_reg <= 1'b0;
      i_cut_reg <= 1'b0;
      i_sweep_reg <= 1'b0;
      i_drop_reg <= 1'b0;
      c_miss_reg <= 3'd0;
    end else begin
      i_valid_reg <= b_store || b_ro_reg;
      i_ro_reg <= b_ro_reg;
      i_cut_reg <= b_cut_reg;
      i_sweep_reg <= b_sweep_reg;
      i_drop_reg <= b_drop_reg;
      c_miss_reg <= {
        b_valid_reg && !b_no_slot && !b_late && b_beyond,
        b_valid_reg && !b_no_slot && b_late,
        b_valid_reg && b_no_slot
      };
    end
  end

  always @(posedge clk) begin
    i_last_reg <= b_ro_reg && b_last_reg;
    i_addr_reg <= {b_tag_reg[`PK_NTC_ROW_W-1:0], c_slot};
    i_tag_reg <= b_tag_reg;
    i_alloc_reg <= b_alloc_reg;
    i_demand_reg <= b_demand_reg;
    i_onu_reg <= cfg_pin_onu[b_slot_reg*`PK_ONU_W+:`PK_ONU_W];  // read-out only
  end

  // STORE
  wire x_write;
  wire [`PK_NTC_CELL_AW-1:0] x_addr;
  wire [`PK_NTC_CELL_W-1:0] x_cell_next;
  wire [`PK_NTC_CELL_W-1:0] cell_rd_data;

  pk_ram_1r1w #(
      .DEPTH(`PK_NTC_CELLS),
      .WIDTH(`PK_NTC_CELL_W)
  ) u_store (
      .clk(clk),
      .wr_en(!init_done_reg || x_write),
      .wr_addr(init_done_reg ? x_addr : init_addr_reg),
      .wr_data(init_done_reg ? x_cell_next : {`PK_NTC_CELL_W{1'b0}}),
      .rd_en(i_valid_reg),
      .rd_addr(i_addr_reg),
      .rd_data(cell_rd_data)
  );

  // STAGE M: READ IN FLIGHT
  reg m_valid_reg;
  reg m_ro_reg;
  reg m_cut_reg;
  reg m_sweep_reg;
  reg m_drop_reg;
  reg m_last_reg;
  reg [`PK_NTC_CELL_AW-1:0] m_addr_reg;
  reg [`PK_NTC_TAG_W-1:0] m_tag_reg;
  reg [`PK_ALLOC_W-1:0] m_alloc_reg;
  reg [`PK_NTC_DEMAND_W-1:0] m_demand_reg;
  reg [`PK_ONU_W-1:0] m_onu_reg;
  reg m_onu_on_reg;

  always @(posedge clk) begin
    if (rst) begin
      m_valid_reg <= 1'b0;
      m_ro_reg <= 1'b0;
      m_cut_reg <= 1'b0;
      m_sweep_reg <= 1'b0;
      m_drop_reg <= 1'b0;
      m_last_reg <= 1'b0;
    end else begin
      m_valid_reg <= i_valid_reg;
      m_ro_reg <= i_ro_reg;
      m_cut_reg <= i_cut_reg;
      m_sweep_reg <= i_sweep_reg;
      m_drop_reg <= i_drop_reg;
      m_last_reg <= i_last_reg;
    end
  end

  always @(posedge clk) begin
    m_addr_reg <= i_addr_reg;
    m_tag_reg <= i_tag_reg;
    m_alloc_reg <= i_alloc_reg;
    m_demand_reg <= i_demand_reg;
    m_onu_reg <= i_onu_reg;
    // pk_range latches grant_en at the cutoff, so it holds through the read-out.
    m_onu_on_reg <= grant_en[i_onu_reg];
  end

  // STAGE X: CELL UPDATE
  reg x_valid_reg;
  reg x_ro_reg;
  reg x_cut_reg;
  reg x_sweep_reg;
  reg x_drop_reg;
  reg x_last_reg;
  reg [`PK_NTC_CELL_AW-1:0] x_addr_reg;
  reg [`PK_NTC_TAG_W-1:0] x_tag_reg;
  reg [`PK_ALLOC_W-1:0] x_alloc_reg;
  reg [`PK_NTC_DEMAND_W-1:0] x_demand_reg;
  reg x_en_reg;
  reg [`PK_ALLOC_W-1:0] x_owner_reg;
  reg [`PK_GRANT_W-1:0] x_size_reg;
  reg [`PK_WORD_W-1:0] x_offset_reg;
  reg [`PK_ONU_W-1:0] x_onu_reg;
  reg [`PK_PROF_W-1:0] x_prof_reg;
  reg x_onu_on_reg;

  // A read-out step takes its slot fields here, by the slot in its cell
  // address, rather than carrying them from stage C. The active table changes
  // only at a frame start, and a read-out never spans one.
  wire [`PK_PIN_W-1:0] m_slot = m_addr_reg[`PK_PIN_W-1:0];

  always @(posedge clk) begin
    if (rst) begin
      x_valid_reg <= 1'b0;
      x_ro_reg <= 1'b0;
      x_cut_reg <= 1'b0;
      x_sweep_reg <= 1'b0;
      x_drop_reg <= 1'b0;
      x_last_reg <= 1'b0;
    end else begin
      x_valid_reg <= m_valid_reg;
      x_ro_reg <= m_ro_reg;
      x_cut_reg <= m_cut_reg;
      x_sweep_reg <= m_sweep_reg;
      x_drop_reg <= m_drop_reg;
      x_last_reg <= m_last_reg;
    end
  end

  always @(posedge clk) begin
    x_addr_reg <= m_addr_reg;
    x_tag_reg <= m_tag_reg;
    x_alloc_reg <= m_alloc_reg;
    x_demand_reg <= m_demand_reg;
    x_en_reg <= cfg_pinned[m_slot*64+`PK_PIN_EN];
    x_owner_reg <= cfg_pinned[m_slot*64+52+:`PK_ALLOC_W];
    x_size_reg <= cfg_pinned[m_slot*64+32+:`PK_GRANT_W];
    x_offset_reg <= cfg_pinned[m_slot*64+:`PK_WORD_W];
    x_onu_reg <= m_onu_reg;
    x_prof_reg <= cfg_pin_prof[m_slot*`PK_PROF_W+:`PK_PROF_W];
    x_onu_on_reg <= m_onu_on_reg;
  end

  // Writes of the last two cycles are forwarded, because the RAM read of a
  // younger op to the same cell was issued before or with them.
  reg f1_valid_reg;
  reg f2_valid_reg;
  reg [`PK_NTC_CELL_AW-1:0] f1_addr_reg;
  reg [`PK_NTC_CELL_AW-1:0] f2_addr_reg;
  reg [`PK_NTC_CELL_W-1:0] f1_cell_reg;
  reg [`PK_NTC_CELL_W-1:0] f2_cell_reg;

  wire f1_hit = f1_valid_reg && (f1_addr_reg == x_addr_reg);
  wire f2_hit = f2_valid_reg && (f2_addr_reg == x_addr_reg);
  wire [`PK_NTC_CELL_W-1:0] x_cell = f1_hit ? f1_cell_reg : f2_hit ? f2_cell_reg : cell_rd_data;

  wire [`PK_NTC_DEMAND_W-1:0] old_demand = x_cell[`PK_CELL_DEMAND];
  wire [`PK_ALLOC_W-1:0] old_alloc = x_cell[`PK_CELL_ALLOC];
  wire [`PK_NTC_TAG_W-1:0] old_tag = x_cell[`PK_CELL_TAG];

  wire x_full = (old_demand != {`PK_NTC_DEMAND_W{1'b0}});
  wire x_expired = x_valid_reg && x_full && (old_tag != x_tag_reg);
  wire x_other = x_ro_reg ? (!x_en_reg || (x_owner_reg != old_alloc)) : (x_alloc_reg != old_alloc);
  wire x_reassigned = x_valid_reg && x_full && (old_tag == x_tag_reg) && x_other;
  wire x_merge = x_full && (old_tag == x_tag_reg) && !x_other;
  wire x_disabled = x_ro_reg && x_merge && !x_onu_on_reg;
  wire x_grant = x_valid_reg && x_ro_reg && x_merge && x_onu_on_reg;
  wire x_truncated = x_grant && (old_demand > x_size_reg);
  wire [`PK_GRANT_W-1:0] x_words = x_truncated ? x_size_reg : old_demand;

  wire [`PK_NTC_DEMAND_W:0] x_sum = {1'b0, old_demand} + {1'b0, x_demand_reg};
  wire [`PK_NTC_DEMAND_W-1:0] x_sum_sat = x_sum[`PK_NTC_DEMAND_W] ? DEMAND_MAX
                                                                 : x_sum[`PK_NTC_DEMAND_W-1:0];
  wire [`PK_NTC_DEMAND_W-1:0] x_demand_next = x_merge ? x_sum_sat : x_demand_reg;

  assign x_write = x_valid_reg;
  assign x_addr = x_addr_reg;
  assign x_cell_next = x_ro_reg ? {`PK_NTC_CELL_W{1'b0}} : {x_tag_reg, x_alloc_reg, x_demand_next};

  always @(posedge clk) begin
    if (rst) begin
      f1_valid_reg <= 1'b0;
      f2_valid_reg <= 1'b0;
    end else begin
      f1_valid_reg <= x_valid_reg;
      f2_valid_reg <= f1_valid_reg;
    end
  end

  always @(posedge clk) begin
    f1_addr_reg <= x_addr_reg;
    f1_cell_reg <= x_cell_next;
    f2_addr_reg <= f1_addr_reg;
    f2_cell_reg <= f1_cell_reg;
  end

  // PINNED GRANT LISTS
  // The last step of a read-out puts its grant in the beat marked last, or a
  // beat of zero words when it has none, so every step takes one list slot
  // at most and back-to-back read-outs never meet at the list input.
  wire x_give = x_grant && (x_words != {`PK_GRANT_W{1'b0}});
  wire x_end = x_valid_reg && x_ro_reg && x_last_reg;

  reg p_valid_reg;
  reg p_grant_reg;
  reg [`PK_PIN_BEAT_W-1:0] p_data_reg;

  always @(posedge clk) begin
    if (rst) begin
      p_valid_reg <= 1'b0;
      p_grant_reg <= 1'b0;
    end else begin
      p_valid_reg <= x_give || x_end || x_sweep_reg;
      p_grant_reg <= x_give;
    end
  end

  always @(posedge clk) begin
    if (x_give) begin
      p_data_reg <= {x_last_reg, x_offset_reg, x_words, old_alloc, x_onu_reg, x_prof_reg};
    end else begin
      p_data_reg <= {1'b1, {(`PK_PIN_BEAT_W - 1) {1'b0}}};
    end
  end

  // Each list has a bank of its own, so the list of a dropped cutoff can be
  // cleared while the list of the run before it still waits. The list of the
  // cutoff that dropped it takes the same bank. A cutoff's list starts when
  // its first step reaches stage X, where the beats before it are already in
  // stage P, so the clear takes the last beat of the dropped list with it.
  reg wr_bank_reg;  // bank of the newest list
  reg rd_bank_reg;  // bank the planner reads
  reg [5:0] list_grants_reg;  // grant beats of the newest list

  wire list_start = x_cut_reg;
  wire list_clear = x_cut_reg && x_drop_reg;

  always @(posedge clk) begin
    if (rst) begin
      wr_bank_reg <= 1'b1;
      rd_bank_reg <= 1'b0;
      list_grants_reg <= 6'd0;
    end else begin
      if (list_start && !list_clear) wr_bank_reg <= !wr_bank_reg;
      if (pin_valid && pin_ready && pin_last) rd_bank_reg <= !rd_bank_reg;
      if (list_start) list_grants_reg <= 6'd0;
      else if (p_valid_reg && p_grant_reg) list_grants_reg <= list_grants_reg + 1'b1;
    end
  end

  // From the drop pulse until the clear the planner sees nothing of the bank
  // that the drop clears. That is the bank of the newest list once the list
  // starts still in the pipeline ahead of the dropping cutoff have taken
  // their banks. Drops do not move the bank, so a second drop in flight
  // clears the same one.
  wire ahead_flip = (b_cut_reg && !b_drop_reg) ^ (i_cut_reg && !i_drop_reg) ^
      (m_cut_reg && !m_drop_reg) ^ (x_cut_reg && !x_drop_reg);
  wire drop_bank = wr_bank_reg ^ ahead_flip;
  wire drop_flight = b_drop_reg || i_drop_reg || m_drop_reg || x_drop_reg;

  reg drop_bank_reg;

  always @(posedge clk) begin
    if (rst) drop_bank_reg <= 1'b0;
    else if (cutoff_drop) drop_bank_reg <= drop_bank;
  end

  wire list_hide = (cutoff_drop && (rd_bank_reg == drop_bank)) ||
      (drop_flight && (rd_bank_reg == drop_bank_reg));

  wire [2*`PK_PIN_BEAT_W-1:0] bank_data;
  wire [1:0] bank_out_valid;
  wire [1:0] bank_in_ready;
  wire [11:0] bank_count;

  genvar g;
  generate
    for (g = 0; g < 2; g = g + 1) begin : g_bank
      localparam [0:0] BANK = g;

      pk_fifo #(
          .DEPTH(32),
          .WIDTH(`PK_PIN_BEAT_W)
      ) u_list (
          .clk(clk),
          .rst(rst || (list_clear && (wr_bank_reg == BANK))),
          .in_valid(p_valid_reg && !list_clear && (wr_bank_reg == BANK)),
          .in_data(p_data_reg),
          .in_ready(bank_in_ready[g]),
          .out_valid(bank_out_valid[g]),
          .out_data(bank_data[g*`PK_PIN_BEAT_W+:`PK_PIN_BEAT_W]),
          .out_ready(pin_ready && !list_hide && (rd_bank_reg == BANK)),
          .count(bank_count[g*6+:6])
      );
    end
  endgenerate

  wire [`PK_PIN_BEAT_W-1:0] list_data = bank_data[rd_bank_reg*`PK_PIN_BEAT_W+:`PK_PIN_BEAT_W];

  assign pin_valid = bank_out_valid[rd_bank_reg] && !list_hide;
  assign pin_last = list_data[54];
  assign pin_offset = list_data[53:37];
  assign pin_words = list_data[36:20];
  assign pin_alloc = list_data[19:10];
  assign pin_onu = list_data[9:2];
  assign pin_prof = list_data[1:0];

  // DROPPED GRANTS
  // A dropped grant counts as expired in a cycle in which the store counts no
  // miss of its own, so the cell events stay one-hot. The step of the last
  // cycle is taken off the count one cycle late, which keeps the compare off
  // the cell path.
  wire x_cell_miss = x_expired || x_reassigned || (x_valid_reg && x_disabled);
  wire [6:0] expire_add = list_clear ? {1'b0, list_grants_reg} + {6'd0, p_valid_reg && p_grant_reg}
                                     : 7'd0;

  reg [6:0] expire_left_reg;  // dropped grants not yet counted
  reg expire_step_reg;

  wire expire_have = expire_left_reg > {6'd0, expire_step_reg};
  wire expire_step = expire_have && !x_cell_miss;

  always @(posedge clk) begin
    if (rst) begin
      expire_left_reg <= 7'd0;
      expire_step_reg <= 1'b0;
    end else begin
      expire_left_reg <= expire_left_reg + expire_add - {6'd0, expire_step_reg};
      expire_step_reg <= expire_step;
    end
  end

  // EVENTS
  reg [`PK_NTC_MISS_N-1:0] ev_miss_reg;

  always @(posedge clk) begin
    if (rst) begin
      ev_miss_reg <= {`PK_NTC_MISS_N{1'b0}};
    end else begin
      ev_miss_reg[`PK_NTC_LATE] <= c_miss_reg[1];
      ev_miss_reg[`PK_NTC_HORIZON] <= c_miss_reg[2];
      ev_miss_reg[`PK_NTC_NO_SLOT] <= c_miss_reg[0];
      ev_miss_reg[`PK_NTC_REASSIGNED] <= x_reassigned;
      ev_miss_reg[`PK_NTC_DISABLED] <= x_valid_reg && x_disabled;
      ev_miss_reg[`PK_NTC_EXPIRED] <= x_expired || expire_step;
      ev_miss_reg[`PK_NTC_TRUNCATED] <= x_truncated;
    end
  end

  assign ev_ntc_miss = ev_miss_reg;

  wire unused_bits = ^{
      bank_in_ready,
      bank_count,
      tb_frame[`PK_FRAME_W-1:`PK_FR16_W],
      a_dist[`PK_NTC_ROW_W-1:0]
  };

endmodule
