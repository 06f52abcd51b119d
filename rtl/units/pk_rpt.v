// Report FIFO, validation, and the hold of later reports at the cutoff.
`include "pk_defs.vh"

module pk_rpt (
    input  wire                    clk,
    input  wire                    rst,
    input  wire                    sys_ready,
    input  wire                    s_rpt_tvalid,
    output wire                    s_rpt_tready,
    input  wire [`PK_STREAM_W-1:0] s_rpt_tdata,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ `PK_FRAME_W-1:0] tb_frame,
    input  wire                    tb_cutoff,
    input  wire                    tb_slip,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [             1:0] tb_mod3,
    input  wire [ `PK_NUM_ONU-1:0] onu_active,
    input  wire                    bank_sel,
    input  wire                    cfg_swap,
    input  wire [ `PK_NUM_ONU-1:0] cfg_block_moved,
    input  wire                    moved_wr_en,
    input  wire [   `PK_ALLOC_W:0] moved_wr_addr,
    input  wire                    moved_wr_data,
    output wire                    sla_rd_en,
    output wire [ `PK_ALLOC_W-1:0] sla_rd_addr,
    input  wire                    sla_rd_gnt,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                    sla_rd_valid,
    input  wire [           127:0] sla_rd_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                    ctx_op_valid,
    input  wire                    ctx_op_ready,
    output wire [ `PK_ALLOC_W-1:0] ctx_op_addr,
    output wire [    `PK_OP_W-1:0] ctx_op_code,
    output wire [            63:0] ctx_op_arg,
    input  wire                    dba_done,
    input  wire                    plan_idle,
    output wire                    rpt_drained,
    output wire                    run_cutoff,
    output wire                    cutoff_drop,
    output wire [ `PK_FRAME_W-1:0] run_frame,
    output wire [             1:0] run_mod3,
    output wire [ `PK_NUM_ONU-1:0] run_grant_en,
    output wire                    run_bank,
    output wire                    bank_hold,
    output wire                    rpt_init_done,
    output wire                    ev_accepted,
    output wire [  `PK_DROP_N-1:0] ev_drop
);

  localparam FIFO_DEPTH = 512;
  localparam CNT_W = 10;
  localparam OPQ_DEPTH = 8;
  localparam OPQ_W = `PK_ALLOC_W + 55;  // allocation, history use, frame, tag, occupancy
  localparam REP_W = 45;  // allocation 44:35, ONU 34:27, tag 26:24, occupancy 23:0
  localparam SETTLE = 3'd7;  // an op is in the context RAM 8 cycles after it is taken
  localparam RUNS = 6;  // runs kept, enough to cover frames N - 3 to N + 2

  localparam [1:0] ST_FREE = 2'd0;
  localparam [1:0] ST_DRAIN = 2'd1;
  localparam [1:0] ST_HOLD = 2'd2;

  // REPORT FIFO
  wire                    fifo_in_ready;
  wire                    fifo_out_valid;
  wire [`PK_STREAM_W-1:0] fifo_out_data;
  wire [       CNT_W-1:0] fifo_count;
  wire                    fifo_pop;

  assign s_rpt_tready = fifo_in_ready && sys_ready;

  // The frame of acceptance is stored with each report in place of the
  // reserved bits, so the tag check and the last report frame do not depend
  // on how long the report waits in the FIFO.
  wire [`PK_STREAM_W-1:0] fifo_in_data = {
    |(s_rpt_tdata & `PK_RPT_RSVD_MASK),
    tb_frame[15:0],
    s_rpt_tdata[`PK_RPT_OCC],
    s_rpt_tdata[`PK_RPT_TAG],
    s_rpt_tdata[`PK_RPT_ONU],
    s_rpt_tdata[`PK_RPT_ALLOC]
  };

  pk_fifo #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH(`PK_STREAM_W)
  ) u_fifo (
      .clk      (clk),
      .rst      (rst),
      .in_valid (s_rpt_tvalid && sys_ready),
      .in_data  (fifo_in_data),
      .in_ready (fifo_in_ready),
      .out_valid(fifo_out_valid),
      .out_data (fifo_out_data),
      .out_ready(fifo_pop),
      .count    (fifo_count)
  );

  // CUTOFF MARK
  reg [1:0] state_reg;
  reg [CNT_W-1:0] mark_left_reg;  // reports before the mark still in the FIFO
  reg [2:0] settle_reg;
  reg drained_reg;
  reg init_done_reg;
  wire drain_end;

  // A cutoff that comes before dba_done of the run before is kept and
  // drained once that run is done, so that the realigned frame still gets
  // its run. A second cutoff in that time takes the place of the kept one,
  // whose frame then gets no run, and cutoff_drop tells pk_notice to drop
  // the pinned list read out for it.
  reg kept_reg;
  reg [CNT_W-1:0] kept_left_reg;  // reports before the kept cutoff still in the FIFO
  reg [`PK_FRAME_W-1:0] kept_frame_reg;
  reg [1:0] kept_mod3_reg;
  reg [`PK_NUM_ONU-1:0] kept_en_reg;
  reg kept_bank_reg;
  reg drain_cutoff_reg;
  reg drop_cutoff_reg;
  reg [`PK_FRAME_W-1:0] drain_frame_reg;
  reg [1:0] drain_mod3_reg;

  wire hold_end = (state_reg == ST_HOLD) && dba_done;
  wire drain_start = ((state_reg == ST_FREE) && tb_cutoff) || (hold_end && (kept_reg || tb_cutoff));
  wire keep_cutoff = tb_cutoff && ((state_reg == ST_DRAIN) ||
      ((state_reg == ST_HOLD) && (!dba_done || kept_reg)));
  wire drop_cutoff = keep_cutoff && kept_reg && !hold_end;
  wire [`PK_FRAME_W-1:0] start_frame = kept_reg ? kept_frame_reg : tb_frame;
  wire [1:0] start_mod3 = kept_reg ? kept_mod3_reg : tb_mod3;

  // RUN INPUTS
  // The grant-enable vector and the table bank are taken at the cutoff, also
  // for a kept one, and stay with the run until dba_done. While the run or the
  // kept cutoff still uses the bank of before a swap, bank_hold defers the
  // copy-back into that bank.
  reg [`PK_NUM_ONU-1:0] run_en_reg;
  reg run_bank_reg;
  reg bank_hold_reg;

  always @(posedge clk) begin
    if (rst) begin
      run_en_reg    <= {`PK_NUM_ONU{1'b0}};
      run_bank_reg  <= 1'b0;
      bank_hold_reg <= 1'b0;
    end else begin
      if (drain_start) begin
        run_en_reg   <= kept_reg ? kept_en_reg : onu_active;
        run_bank_reg <= kept_reg ? kept_bank_reg : bank_sel;
      end
      bank_hold_reg <= ((state_reg != ST_FREE) && (run_bank_reg != bank_sel)) ||
          (kept_reg && (kept_bank_reg != bank_sel));
    end
  end

  wire pop_allowed = (state_reg == ST_FREE) ||
      ((state_reg == ST_DRAIN) && (mark_left_reg != {CNT_W{1'b0}}));

  // LOOKUP REQUEST STAGE
  reg req_valid_reg;
  reg req_lookup_reg;
  reg req_rsvd_reg;
  reg req_range_reg;
  reg [REP_W-1:0] req_rep_reg;
  reg [15:0] req_frame_reg;

  reg d1_valid_reg;
  reg d2_valid_reg;
  reg d3_valid_reg;
  wire [3:0] opq_count;
  /* verilator lint_off UNUSEDSIGNAL */
  wire opq_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // Room for every report in flight, so the fixed-latency stages never stall
  wire room = ({1'b0, opq_count} + d1_valid_reg + d2_valid_reg + d3_valid_reg) < OPQ_DEPTH;
  wire req_advance = req_valid_reg && room && (!req_lookup_reg || sla_rd_gnt);

  assign fifo_pop = fifo_out_valid && pop_allowed && (!req_valid_reg || req_advance);

  wire beat_rsvd = fifo_out_data[63];
  wire beat_range = |fifo_out_data[11:10];
  wire [15:0] beat_frame = fifo_out_data[62:47];
  wire [REP_W-1:0] beat_rep = {
    fifo_out_data[9:0], fifo_out_data[19:12], fifo_out_data[22:20], fifo_out_data[46:23]
  };

  always @(posedge clk) begin
    if (rst) req_valid_reg <= 1'b0;
    else if (fifo_pop) req_valid_reg <= 1'b1;
    else if (req_advance) req_valid_reg <= 1'b0;
    if (fifo_pop) begin
      req_rep_reg    <= beat_rep;
      req_frame_reg  <= beat_frame;
      req_rsvd_reg   <= beat_rsvd;
      req_range_reg  <= beat_range;
      req_lookup_reg <= !beat_rsvd && !beat_range;
    end
  end

  assign sla_rd_en   = req_valid_reg && req_lookup_reg && room;
  assign sla_rd_addr = req_rep_reg[44:35];

  // MOVED BITS
  // Both banks are read as the report enters the request stage, and d1 picks
  // the bank of the last swap, so the pick changes in the same cycle as the
  // old-run marks. The data stays on the RAM outputs until the next pop, which
  // comes no earlier than the cycle the report moves on to d1.
  // Each bank is a register-file tile of 32 words (allocation[9:5]) of 32 bits
  // (allocation[4:0]), written one bit at a time. A write leaves the word read
  // in the same cycle undefined, so the banks have separate tiles, and the
  // writes, which go to the bank of the next swap, never touch the word picked.
  localparam MOVED_SEL_W = 5;  // allocation bits that pick a bit in the word
  localparam MOVED_W = 1 << MOVED_SEL_W;

  reg moved_bank_reg;  // bank of the last swap
  wire [2*MOVED_W-1:0] moved_rd_data;

  always @(posedge clk) begin
    if (rst) moved_bank_reg <= 1'b0;
    else if (cfg_swap) moved_bank_reg <= !moved_bank_reg;
  end

  genvar b;
  generate
    for (b = 0; b < 2; b = b + 1) begin : g_moved
      localparam [0:0] BANK = b;

      pk_ram_1r1w #(
          .DEPTH    (`PK_NUM_ALLOC / MOVED_W),
          .WIDTH    (MOVED_W),
          .WR_WIDTH (1),
          .FLOP_BITS(0)
      ) u_moved (
          .clk    (clk),
          .wr_en  (moved_wr_en && (moved_wr_addr[`PK_ALLOC_W] == BANK)),
          .wr_addr(moved_wr_addr[`PK_ALLOC_W-1:0]),
          .wr_data(moved_wr_data),
          .rd_en  (fifo_pop),
          .rd_addr(fifo_out_data[`PK_ALLOC_W-1:MOVED_SEL_W]),
          .rd_data(moved_rd_data[b*MOVED_W+:MOVED_W])
      );
    end
  endgenerate

  // LOOKUP LATENCY
  reg                  d1_rsvd_reg;
  reg                  d1_range_reg;
  reg  [    REP_W-1:0] d1_rep_reg;
  reg                  d1_block_reg;
  reg  [         15:0] d1_frame_reg;
  reg  [         15:0] d2_frame_reg;
  reg                  d2_rsvd_reg;
  reg                  d2_range_reg;
  reg  [    REP_W-1:0] d2_rep_reg;
  reg                  d3_rsvd_reg;
  reg                  d3_range_reg;
  reg                  d3_active_reg;
  reg                  d3_tag_ok_reg;
  reg  [         15:0] d3_frame_reg;
  reg  [    REP_W-1:0] d3_rep_reg;

  wire [`PK_TAG_W-1:0] d2_age = d2_frame_reg[`PK_TAG_W-1:0] - d2_rep_reg[26:24];

  always @(posedge clk) begin
    if (rst) begin
      d1_valid_reg <= 1'b0;
      d2_valid_reg <= 1'b0;
      d3_valid_reg <= 1'b0;
    end else begin
      d1_valid_reg <= req_advance;
      d2_valid_reg <= d1_valid_reg;
      d3_valid_reg <= d2_valid_reg;
    end
    d1_rsvd_reg   <= req_rsvd_reg;
    d1_range_reg  <= req_range_reg;
    d1_rep_reg    <= req_rep_reg;
    d1_frame_reg  <= req_frame_reg;
    d1_block_reg  <= cfg_block_moved[req_rep_reg[34:27]];
    d2_frame_reg  <= d1_frame_reg;
    d2_rsvd_reg   <= d1_rsvd_reg;
    d2_range_reg  <= d1_range_reg;
    d2_rep_reg    <= d1_rep_reg;
    d3_rsvd_reg   <= d2_rsvd_reg;
    d3_range_reg  <= d2_range_reg;
    d3_active_reg <= onu_active[d2_rep_reg[34:27]];
    d3_tag_ok_reg <= d2_age <= 3'd3;
    d3_frame_reg  <= d2_frame_reg;
    d3_rep_reg    <= d2_rep_reg;
  end

  // RECENT RUNS
  // A history entry holds the grant of the last run that visited its
  // allocation in its slot. The ONU's grant-enable bit of each recent run tells
  // which run that was, so an entry left from before a time out of service is
  // never taken for a recent frame, however long that time was.
  // A swap can move an allocation to another ONU, enable it again or move its
  // ONU's block, which the runs before it do not show. Those runs are marked
  // old, and so is a run recorded after the swap that plans from the bank of
  // before it. They count for a report accepted in a frame before the swap frame, so
  // the outcome follows the frame of acceptance and not the time the report
  // leaves the FIFO, and for an allocation the swap kept in place.
  reg [`PK_FR16_W-1:0] cut_frame_reg;
  reg [1:0] cut_slot_reg;  // (N + 2) mod 3
  reg [RUNS-1:0] run_valid_reg;
  reg [RUNS-1:0] run_old_reg;  // cutoff before the last swap
  reg [`PK_FR16_W-1:0] swap_frame_reg;
  reg [`PK_FR16_W-1:0] run_frame_reg[0:RUNS-1];
  reg [1:0] run_slot_reg[0:RUNS-1];
  reg [`PK_NUM_ONU-1:0] run_onus_reg[0:RUNS-1];
  reg [RUNS-1:0] d2_run_hit_reg;
  reg [2:0] d3_hist_use_reg;
  reg [8:0] d3_hist_tag_reg;

  integer r;
  integer h;
  integer q;
  integer s;

  always @(posedge clk) begin
    if (rst) begin
      cut_frame_reg <= {`PK_FR16_W{1'b0}};
      cut_slot_reg <= 2'd2;
      run_valid_reg <= {RUNS{1'b0}};
      run_old_reg <= {RUNS{1'b0}};
      swap_frame_reg <= {`PK_FR16_W{1'b0}};
    end else begin
      if (drain_start) begin
        cut_frame_reg <= start_frame[`PK_FR16_W-1:0];
        cut_slot_reg  <= (start_mod3 == 2'd0) ? 2'd2 : (start_mod3 == 2'd1) ? 2'd0 : 2'd1;
      end
      if (drain_end) run_valid_reg <= {run_valid_reg[RUNS-2:0], 1'b1};
      if (cfg_swap) begin
        run_old_reg    <= {RUNS{1'b1}};
        swap_frame_reg <= tb_frame[`PK_FR16_W-1:0];
      end else if (drain_end) begin
        run_old_reg <= {run_old_reg[RUNS-2:0], run_bank_reg != bank_sel};
      end
    end
  end

  always @(posedge clk) begin
    if (drain_end) begin
      run_frame_reg[0] <= cut_frame_reg + 16'd2;
      run_slot_reg[0]  <= cut_slot_reg;
      run_onus_reg[0]  <= run_en_reg;
      for (r = 1; r < RUNS; r = r + 1) begin
        run_frame_reg[r] <= run_frame_reg[r-1];
        run_slot_reg[r]  <= run_slot_reg[r-1];
        run_onus_reg[r]  <= run_onus_reg[r-1];
      end
    end
  end

  // Frames wrap at 16 bits, but the old runs leave the record long before a
  // report frame can wrap past the swap frame.
  wire [`PK_FR16_W-1:0] d1_swap_lead = swap_frame_reg - d1_frame_reg;
  wire d1_before_swap = (d1_swap_lead != 16'd0) && !d1_swap_lead[`PK_FR16_W-1];
  wire d1_kept = !moved_rd_data[{moved_bank_reg, d1_rep_reg[35+:MOVED_SEL_W]}] && !d1_block_reg;

  always @(posedge clk) begin
    for (h = 0; h < RUNS; h = h + 1) begin
      d2_run_hit_reg[h] <= run_valid_reg[h] && (!run_old_reg[h] || d1_before_swap || d1_kept) &&
          run_onus_reg[h][d1_rep_reg[34:27]];
    end
  end

  // Entry s counts when the newest run of slot s that visited the ONU planned
  // one of the frames F + 1 to F + 4.
  wire [`PK_FR16_W-1:0] d2_report_frame = d2_frame_reg - {13'd0, d2_age};

  reg [2:0] d2_hist_use;
  reg [8:0] d2_hist_tag;
  reg [`PK_FR16_W-1:0] d2_run_age;

  always @(*) begin
    d2_hist_use = 3'b000;
    d2_hist_tag = 9'd0;
    d2_run_age  = {`PK_FR16_W{1'b0}};
    for (s = 0; s < 3; s = s + 1) begin
      for (q = RUNS - 1; q >= 0; q = q - 1) begin
        if (d2_run_hit_reg[q] && (run_slot_reg[q] == s[1:0])) begin
          d2_run_age = run_frame_reg[q] - d2_report_frame;
          d2_hist_use[s] = (d2_run_age != 16'd0) && (d2_run_age <= 16'd4);
          d2_hist_tag[3*s+:3] = run_frame_reg[q][`PK_TAG_W-1:0];
        end
      end
    end
  end

  always @(posedge clk) begin
    d3_hist_use_reg <= d2_hist_use;
    d3_hist_tag_reg <= d2_hist_tag;
  end

  // VALIDATION
  wire sla_enabled = sla_rd_data[`PK_SLA_EN];
  wire sla_onu_ok = sla_rd_data[`PK_SLA_ONU] == d3_rep_reg[34:27];

  reg [`PK_DROP_N-1:0] drop;

  always @(*) begin
    drop = {`PK_DROP_N{1'b0}};
    if (d3_rsvd_reg) drop[`PK_DROP_RSVD] = 1'b1;
    else if (d3_range_reg) drop[`PK_DROP_RANGE] = 1'b1;
    else if (!sla_enabled) drop[`PK_DROP_DISABLED] = 1'b1;
    else if (!sla_onu_ok) drop[`PK_DROP_ONU] = 1'b1;
    else if (!d3_active_reg) drop[`PK_DROP_INACTIVE] = 1'b1;
    else if (!d3_tag_ok_reg) drop[`PK_DROP_TAG] = 1'b1;
  end

  wire                  apply = d3_valid_reg && (drop == {`PK_DROP_N{1'b0}});

  reg                   ev_accepted_reg;
  reg  [`PK_DROP_N-1:0] ev_drop_reg;

  always @(posedge clk) begin
    if (rst) begin
      ev_accepted_reg <= 1'b0;
      ev_drop_reg     <= {`PK_DROP_N{1'b0}};
    end else begin
      ev_accepted_reg <= apply;
      ev_drop_reg     <= d3_valid_reg ? drop : {`PK_DROP_N{1'b0}};
    end
  end

  assign ev_accepted = ev_accepted_reg;
  assign ev_drop     = ev_drop_reg;

  // CONTEXT OPS
  wire [OPQ_W-1:0] opq_in = {
    d3_rep_reg[44:35], d3_hist_tag_reg, d3_hist_use_reg, d3_frame_reg, d3_rep_reg[26:0]
  };
  wire [OPQ_W-1:0] opq_out;

  pk_fifo #(
      .DEPTH(OPQ_DEPTH),
      .WIDTH(OPQ_W)
  ) u_opq (
      .clk      (clk),
      .rst      (rst),
      .in_valid (apply),
      .in_data  (opq_in),
      .in_ready (opq_in_ready),
      .out_valid(ctx_op_valid),
      .out_data (opq_out),
      .out_ready(ctx_op_ready),
      .count    (opq_count)
  );

  assign ctx_op_addr = opq_out[OPQ_W-1:55];
  assign ctx_op_code = `PK_OP_REPORT;
  assign ctx_op_arg  = {4'd0, opq_out[54:43], opq_out[42:27], 5'd0, opq_out[26:0]};

  // DRAIN AND HOLD
  wire pipe_empty = !req_valid_reg && !d1_valid_reg && !d2_valid_reg && !d3_valid_reg &&
      (opq_count == 4'd0);
  assign drain_end = (state_reg == ST_DRAIN) && (mark_left_reg == {CNT_W{1'b0}}) && pipe_empty &&
      (settle_reg == 3'd0) && plan_idle;

  always @(posedge clk) begin
    if (rst) begin
      state_reg        <= ST_FREE;
      mark_left_reg    <= {CNT_W{1'b0}};
      settle_reg       <= 3'd0;
      drained_reg      <= 1'b0;
      init_done_reg    <= 1'b0;
      kept_reg         <= 1'b0;
      kept_bank_reg    <= 1'b0;
      drain_cutoff_reg <= 1'b0;
      drop_cutoff_reg  <= 1'b0;
    end else begin
      init_done_reg <= 1'b1;
      drained_reg   <= drain_end;

      if (ctx_op_valid && ctx_op_ready) settle_reg <= SETTLE;
      else if (settle_reg != 3'd0) settle_reg <= settle_reg - 1'b1;

      drain_cutoff_reg <= drain_start;
      drop_cutoff_reg  <= drop_cutoff;
      if (drain_start) begin
        drain_frame_reg <= start_frame;
        drain_mod3_reg  <= start_mod3;
      end

      if (keep_cutoff) begin
        kept_reg       <= 1'b1;
        kept_left_reg  <= fifo_count - fifo_pop;
        kept_frame_reg <= tb_frame;
        kept_mod3_reg  <= tb_mod3;
        kept_en_reg    <= onu_active;
        kept_bank_reg  <= bank_sel;
      end else begin
        if (drain_start) kept_reg <= 1'b0;
        if (fifo_pop) kept_left_reg <= kept_left_reg - 1'b1;
      end

      case (state_reg)
        ST_FREE: begin
          if (drain_start) begin
            state_reg     <= ST_DRAIN;
            mark_left_reg <= fifo_count - fifo_pop;
          end
        end
        ST_DRAIN: begin
          if (fifo_pop) mark_left_reg <= mark_left_reg - 1'b1;
          if (drain_end) state_reg <= ST_HOLD;
        end
        default: begin
          if (drain_start) begin
            state_reg     <= ST_DRAIN;
            mark_left_reg <= kept_reg ? kept_left_reg : fifo_count;
          end else if (dba_done) begin
            state_reg <= ST_FREE;
          end
        end
      endcase
    end
  end

  assign rpt_drained   = drained_reg;
  assign run_cutoff    = drain_cutoff_reg;
  assign cutoff_drop   = drop_cutoff_reg;
  assign run_frame     = drain_frame_reg;
  assign run_mod3      = drain_mod3_reg;
  assign run_grant_en  = run_en_reg;
  assign run_bank      = run_bank_reg;
  assign bank_hold     = bank_hold_reg;
  assign rpt_init_done = init_done_reg;

endmodule
