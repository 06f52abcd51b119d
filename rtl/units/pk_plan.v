// Burst merging and placement of one frame, with the map records in time order.
`include "pk_defs.vh"

module pk_plan #(
    parameter PIN_WAIT = 0
) (
    input  wire                    clk,
    input  wire                    rst,
    input  wire                    tb_cutoff,
    input  wire                    tb_slip,
    input  wire                    run_cutoff,
    input  wire [ `PK_FRAME_W-1:0] run_frame,
    input  wire                    cutoff_drop,
    input  wire                    run_start,
    input  wire [           255:0] cfg_profiles,
    input  wire [             9:0] cfg_ovh_max,
    input  wire                    pin_valid,
    output wire                    pin_ready,
    input  wire [  `PK_WORD_W-1:0] pin_offset,
    input  wire [ `PK_GRANT_W-1:0] pin_words,
    input  wire [ `PK_ALLOC_W-1:0] pin_alloc,
    input  wire [   `PK_ONU_W-1:0] pin_onu,
    input  wire [  `PK_PROF_W-1:0] pin_prof,
    input  wire                    pin_last,
    input  wire                    qw_valid,
    output wire                    qw_ready,
    input  wire [  `PK_WORD_W-1:0] qw_start,
    input  wire [ `PK_GRANT_W-1:0] qw_words,
    input  wire                    qw_last,
    input  wire [   `PK_QWI_W-1:0] qw_info,
    input  wire                    eqd_valid,
    output wire                    eqd_ready,
    input  wire [   `PK_ONU_W-1:0] eqd_onu,
    input  wire [   `PK_EQD_W-1:0] eqd_value,
    output wire                    cap_valid,
    output wire [  `PK_WORD_W-1:0] cap_free_words,
    output wire [             5:0] cap_obstacles,
    output wire [             5:0] cap_pinned,
    input  wire                    gnt_valid,
    input  wire [   `PK_ONU_W-1:0] gnt_onu,
    input  wire [ `PK_ALLOC_W-1:0] gnt_alloc,
    input  wire [ `PK_GRANT_W-1:0] gnt_words,
    input  wire [  `PK_PROF_W-1:0] gnt_prof,
    input  wire                    gnt_first,
    input  wire                    gnt_last,
    input  wire                    dba_done,
    output wire                    rec_valid,
    output wire [`PK_STREAM_W-1:0] rec_data,
    output wire                    burst_valid,
    output wire [ `PK_BURST_W-1:0] burst_data,
    output wire                    map_open,
    output wire [   `PK_TAG_W-1:0] map_tag,
    output wire [ `PK_FRAME_W-1:0] map_frame,
    output wire                    map_close,
    output wire                    idle,
    output wire                    ev_pin_drop,
    output wire                    pin_kept_valid,
    output wire [ `PK_ALLOC_W-1:0] pin_kept_alloc,
    output wire [ `PK_GRANT_W-1:0] pin_kept_words
);

  // STATES
  localparam [3:0] S_IDLE = 4'd0;
  localparam [3:0] S_OBS = 4'd1;
  localparam [3:0] S_EQD = 4'd2;
  localparam [3:0] S_NEXT = 4'd3;
  localparam [3:0] S_CALC = 4'd4;
  localparam [3:0] S_DECIDE = 4'd5;
  localparam [3:0] S_GRANT = 4'd6;
  localparam [3:0] S_OBST = 4'd7;
  localparam [3:0] S_PIN = 4'd8;
  localparam [3:0] S_CLOSE = 4'd9;

  localparam [4:0] EQD_WINDOW = 5'd16;  // cycles the update window stays open
  localparam [3:0] EQD_LIMIT = `PK_MAX_EQD_UPD;

  reg [3:0] state_reg;

  // FRAME AND SLIP
  reg [`PK_FRAME_W-1:0] cut_frame_reg;
  reg [`PK_FRAME_W-1:0] map_frame_reg;
  reg [1:0] pend_reg;  // cutoffs pk_rpt has neither started nor dropped
  reg slip_new_reg;  // slip since the newest cutoff
  reg slip_old_reg;  // slip since the cutoff before it
  reg cut_slip_reg;  // slip since the cutoff of the next run
  reg run_slip_reg;  // slip since the cutoff of the run in progress
  reg discard_reg;

  // pk_rpt keeps at most one cutoff while a run drains or plans, and starts
  // or drops it before the next, so the cutoffs still waiting are the newest
  // one or two. The frame and the slip of a run are taken at its run_cutoff,
  // which can come after a newer cutoff. A cutoff in the realign cycle belongs
  // to the new time, so the slip of that cycle counts only for older cutoffs.
  wire cut_pop = run_cutoff || cutoff_drop;
  wire cut_older = (pend_reg == 2'd2);

  always @(posedge clk) begin
    if (rst) begin
      cut_frame_reg <= {`PK_FRAME_W{1'b0}};
      pend_reg <= 2'd0;
      slip_new_reg <= 1'b0;
      slip_old_reg <= 1'b0;
      cut_slip_reg <= 1'b0;
      run_slip_reg <= 1'b0;
    end else begin
      if (tb_cutoff && !cut_pop) begin
        pend_reg <= pend_reg + 1'b1;
      end else if (cut_pop && !tb_cutoff && pend_reg != 2'd0) begin
        pend_reg <= pend_reg - 1'b1;
      end

      if (tb_cutoff) begin
        slip_new_reg <= 1'b0;
        slip_old_reg <= slip_new_reg || tb_slip;
      end else if (tb_slip) begin
        slip_new_reg <= 1'b1;
        slip_old_reg <= 1'b1;
      end

      if (run_cutoff) begin
        cut_frame_reg <= run_frame;
        cut_slip_reg  <= (cut_older ? slip_old_reg : slip_new_reg) || tb_slip;
      end else if (tb_slip) begin
        cut_slip_reg <= 1'b1;
      end

      if (run_start) begin
        run_slip_reg <= cut_slip_reg || tb_slip;
      end else if (tb_slip) begin
        run_slip_reg <= 1'b1;
      end
    end
  end

  // PROFILES
  wire [39:0] prof_ovh;
  wire [35:0] prof_gp;
  wire [31:0] prof_reset_lead;
  wire [31:0] prof_open_lead;
  wire [31:0] prof_close_lag;

  genvar p;
  generate
    for (p = 0; p < `PK_NUM_PROFILE; p = p + 1) begin : g_prof
      reg [47:0] entry_reg;  // bits 63:48 are reserved
      reg [ 8:0] lead_in_reg;  // guard and preamble
      reg [ 9:0] ovh_reg;

      always @(posedge clk) begin
        if (run_start) begin
          entry_reg <= cfg_profiles[p*`PK_PRF_W+:48];
        end
        lead_in_reg <= {1'b0, entry_reg[`PK_PRF_GUARD]} + {1'b0, entry_reg[`PK_PRF_PREAMBLE]};
        ovh_reg <= {1'b0, lead_in_reg} + {2'b0, entry_reg[`PK_PRF_DELIM]};
      end

      assign prof_gp[p*9+:9] = lead_in_reg;
      assign prof_ovh[p*10+:10] = ovh_reg;
      assign prof_reset_lead[p*8+:8] = entry_reg[`PK_PRF_RESET_LEAD];
      assign prof_open_lead[p*8+:8] = entry_reg[`PK_PRF_OPEN_LEAD];
      assign prof_close_lag[p*8+:8] = entry_reg[`PK_PRF_CLOSE_LAG];
    end
  endgenerate

  // QUIET WINDOW LIST
  // A run that starts after a newer cutoff gets an empty list, because
  // pk_range keeps one list and has already replaced this run's with the
  // newer one. Such a run always follows a slip and is discarded.
  reg  list_skip_reg;
  wire obs_qw_ready;

  always @(posedge clk) begin
    if (rst) list_skip_reg <= 1'b0;
    else if (run_start) list_skip_reg <= (pend_reg != 2'd0) || tb_cutoff;
  end

  assign qw_ready = obs_qw_ready && !list_skip_reg;

  // OBSTACLES
  wire obs_push;
  wire [74:0] obs_push_data;
  wire obs_done;
  wire [`PK_WORD_W-1:0] obs_free;
  wire [5:0] obs_count;
  wire [5:0] obs_pinned;

  pk_plan_obs #(
      .QW_MAX  (4),
      .PIN_WAIT(PIN_WAIT)
  ) u_obs (
      .clk(clk),
      .rst(rst),
      .start(run_start),
      .prof_ovh(prof_ovh),
      .pin_valid(pin_valid),
      .pin_ready(pin_ready),
      .pin_offset(pin_offset),
      .pin_words(pin_words),
      .pin_alloc(pin_alloc),
      .pin_onu(pin_onu),
      .pin_prof(pin_prof),
      .pin_last(pin_last),
      .qw_valid(qw_valid || list_skip_reg),
      .qw_ready(obs_qw_ready),
      .qw_start(qw_start),
      .qw_words(list_skip_reg ? {`PK_GRANT_W{1'b0}} : qw_words),
      .qw_last(qw_last || list_skip_reg),
      .qw_info(qw_info),
      .obs_push(obs_push),
      .obs_data(obs_push_data),
      .done(obs_done),
      .free_words(obs_free),
      .obstacles(obs_count),
      .pinned(obs_pinned),
      .ev_pin_drop(ev_pin_drop),
      .kept_valid(pin_kept_valid),
      .kept_alloc(pin_kept_alloc),
      .kept_words(pin_kept_words)
  );

  assign cap_valid = obs_done;
  assign cap_free_words = obs_free;
  assign cap_obstacles = obs_count;
  assign cap_pinned = obs_pinned;

  wire obs_in_ready;
  wire obs_valid;
  wire [74:0] obs_data;
  wire obs_pop;
  wire [5:0] obs_fill;

  pk_fifo #(
      .DEPTH(40),
      .WIDTH(75)
  ) u_obs_fifo (
      .clk(clk),
      .rst(rst),
      .in_valid(obs_push),
      .in_data(obs_push_data),
      .in_ready(obs_in_ready),
      .out_valid(obs_valid),
      .out_data(obs_data),
      .out_ready(obs_pop),
      .count(obs_fill)
  );

  wire obs_head = obs_data[74];
  wire obs_tail = obs_data[73];
  wire obs_grant = obs_data[72];
  wire obs_pin = obs_data[71];
  wire [`PK_WORD_W-1:0] obs_start = obs_data[70:54];
  wire [`PK_WORD_W-1:0] obs_end = obs_data[53:37];
  wire [`PK_GRANT_W-1:0] obs_words = obs_data[36:20];
  wire [`PK_ALLOC_W-1:0] obs_alloc = obs_data[19:10];
  wire [`PK_ONU_W-1:0] obs_onu = obs_data[9:2];
  wire [`PK_PROF_W-1:0] obs_prof = obs_data[1:0];

  // GRANT COLLECTION
  reg [`PK_GRANT_W-1:0] c_sum_reg;
  reg [4:0] c_count_reg;
  reg [`PK_ONU_W-1:0] c_onu_reg;
  reg [`PK_PROF_W-1:0] c_prof_reg;
  reg c_last_reg;
  reg [2:0] done_pipe_reg;
  reg done_seen_reg;

  wire gnt_nonzero = (gnt_words != {`PK_GRANT_W{1'b0}});
  wire [`PK_GRANT_W-1:0] c_sum_base = gnt_first ? {`PK_GRANT_W{1'b0}} : c_sum_reg;
  wire [4:0] c_count_base = gnt_first ? 5'd0 : c_count_reg;

  always @(posedge clk) begin
    if (rst) begin
      c_last_reg <= 1'b0;
      done_pipe_reg <= 3'd0;
    end else begin
      c_last_reg <= gnt_valid && gnt_last;
      done_pipe_reg <= {done_pipe_reg[1:0], dba_done};
    end
  end

  always @(posedge clk) begin
    if (gnt_valid) begin
      c_sum_reg   <= c_sum_base + gnt_words;
      c_count_reg <= c_count_base + {4'd0, gnt_nonzero};
      if (gnt_first) begin
        c_onu_reg  <= gnt_onu;
        c_prof_reg <= gnt_prof;
      end
    end
  end

  // Group summary: ONU, profile, overhead plus payload, non-zero grants.
  wire grp_push = c_last_reg && (c_sum_reg != {`PK_GRANT_W{1'b0}});
  wire [9:0] c_ovh = prof_ovh[c_prof_reg*10+:10];
  wire [31:0] grp_push_data = {c_onu_reg, c_prof_reg, c_sum_reg + {7'd0, c_ovh}, c_count_reg};

  wire grp_in_ready;
  wire grp_valid;
  wire [31:0] grp_data;
  wire grp_pop;
  wire [8:0] grp_fill;

  pk_fifo #(
      .DEPTH(`PK_NUM_ONU),
      .WIDTH(32)
  ) u_grp_fifo (
      .clk(clk),
      .rst(rst),
      .in_valid(grp_push),
      .in_data(grp_push_data),
      .in_ready(grp_in_ready),
      .out_valid(grp_valid),
      .out_data(grp_data),
      .out_ready(grp_pop),
      .count(grp_fill)
  );

  wire gf_in_ready;
  wire gf_valid;
  wire [26:0] gf_data;
  wire gf_pop;
  wire [9:0] gf_fill;

  pk_fifo #(
      .DEPTH(`PK_MAX_RECORDS),
      .WIDTH(27)
  ) u_gnt_fifo (
      .clk(clk),
      .rst(rst),
      .in_valid(gnt_valid && gnt_nonzero),
      .in_data({gnt_alloc, gnt_words}),
      .in_ready(gf_in_ready),
      .out_valid(gf_valid),
      .out_data(gf_data),
      .out_ready(gf_pop),
      .count(gf_fill)
  );

  wire [`PK_ALLOC_W-1:0] gf_alloc = gf_data[26:17];
  wire [`PK_GRANT_W-1:0] gf_words = gf_data[16:0];

  // PLACEMENT STATE
  reg [`PK_WORD_W-1:0] pos_reg;
  reg [`PK_WORD_W-1:0] pos_ovh_reg;
  reg [`PK_WORD_W-1:0] pos_end_reg;
  reg [`PK_WORD_W-1:0] room_reg;
  reg [`PK_WORD_W-1:0] gpos_reg;
  reg split_reg;
  reg cut_reg;
  reg [`PK_GRANT_W-1:0] cut_left_reg;
  reg grp_active_reg;
  reg [`PK_ONU_W-1:0] grp_onu_reg;
  reg [`PK_PROF_W-1:0] grp_prof_reg;
  reg [9:0] grp_ovh_reg;
  reg [`PK_WORD_W-1:0] grp_len_reg;
  reg [4:0] grp_left_reg;
  reg [`PK_WORD_W-1:0] pin_gstart_reg;
  reg [`PK_GRANT_W-1:0] pin_words_reg;
  reg [`PK_ALLOC_W-1:0] pin_alloc_reg;
  reg [`PK_ONU_W-1:0] pin_onu_reg;
  reg [4:0] eqd_wait_reg;
  reg [3:0] eqd_count_reg;

  reg rec_valid_reg;
  reg [`PK_STREAM_W-1:0] rec_data_reg;
  reg map_open_reg;
  reg map_close_reg;
  reg desc_valid_reg;
  reg [`PK_WORD_W-1:0] desc_start_reg;
  reg [`PK_PROF_W-1:0] desc_prof_reg;
  reg [`PK_ONU_W-1:0] desc_onu_reg;
  reg [`PK_BD_OFS_W-1:0] desc_close_reg;  // start of the last burst of a window
  reg [1:0] desc_kind_reg;
  reg desc_head_reg;
  reg desc_tail_reg;
  reg [9:0] desc_first_reg;
  reg [4:0] desc_count_reg;
  reg [`PK_BD_OFS_W-1:0] desc_last_reg;  // last word of the burst or window part
  reg [9:0] rec_count_reg;

  // Ring index of the record being written now.
  wire [9:0] rec_next_index = rec_count_reg + {9'd0, rec_valid_reg};
  wire obs_window = obs_data[1];
  wire [`PK_BD_OFS_W-1:0] obs_last_start = {1'b0, obs_end} - {8'd0, obs_alloc};

  // Grant at the head: a cut grant continues with its remainder.
  wire [`PK_GRANT_W-1:0] left = cut_reg ? cut_left_reg : gf_words;
  wire grant_fits = !split_reg || (left <= room_reg);
  wire grant_last = (grp_left_reg == 5'd1);
  wire obs_reached = obs_valid && (obs_start <= pos_ovh_reg);
  wire burst_fits = !obs_valid || (pos_end_reg <= obs_start);
  wire all_drained = done_seen_reg && (grp_fill == 9'd0) && (gf_fill == 10'd0);

  assign eqd_ready = (state_reg == S_EQD) && !discard_reg && (eqd_count_reg != EQD_LIMIT);
  assign gf_pop = (state_reg == S_GRANT) && gf_valid && grant_fits;
  assign grp_pop = (state_reg == S_NEXT) && grp_valid;
  assign obs_pop = (state_reg == S_OBST);

  // RECORD BUILDERS
  function [`PK_STREAM_W-1:0] burst_rec;
    input [`PK_ONU_W-1:0] onu;
    input [`PK_PROF_W-1:0] prof;
    input [`PK_WORD_W-1:0] start;
    input [`PK_WORD_W-1:0] length;
    begin
      burst_rec = {`PK_RT_BURST, onu, prof, 16'd0, start, length};
    end
  endfunction

  function [`PK_STREAM_W-1:0] grant_rec;
    input [3:0] kind;
    input [`PK_ONU_W-1:0] onu;
    input [`PK_ALLOC_W-1:0] alloc;
    input [`PK_WORD_W-1:0] start;
    input [`PK_WORD_W-1:0] length;
    begin
      grant_rec = {kind, onu, 2'd0, alloc, 6'd0, start, length};
    end
  endfunction

  function [`PK_STREAM_W-1:0] window_rec;
    input [1:0] kind;
    input [`PK_ONU_W-1:0] onu;
    input [`PK_WORD_W-1:0] start;
    input [`PK_WORD_W-1:0] length;
    begin
      if (kind == `PK_KIND_DISCOVERY) begin
        window_rec = {`PK_RT_DISCOVERY, {`PK_ONU_W{1'b0}}, 18'd0, start, length};
      end else begin
        window_rec = {`PK_RT_RANGING, onu, 18'd0, start, length};
      end
    end
  endfunction

  // RECORD COUNT
  always @(posedge clk) begin
    if (rst) begin
      rec_count_reg <= 10'd0;
    end else if (map_open_reg) begin
      rec_count_reg <= 10'd0;
    end else if (rec_valid_reg) begin
      rec_count_reg <= rec_count_reg + 1'b1;
    end
  end

  // CONTROL
  always @(posedge clk) begin
    if (rst) begin
      state_reg <= S_IDLE;
      done_seen_reg <= 1'b0;
      discard_reg <= 1'b0;
      grp_active_reg <= 1'b0;
      cut_reg <= 1'b0;
      split_reg <= 1'b0;
      pos_reg <= {`PK_WORD_W{1'b0}};
      eqd_wait_reg <= 5'd0;
      eqd_count_reg <= 4'd0;
      rec_valid_reg <= 1'b0;
      map_open_reg <= 1'b0;
      map_close_reg <= 1'b0;
      desc_valid_reg <= 1'b0;
      map_frame_reg <= {`PK_FRAME_W{1'b0}};
    end else begin
      rec_valid_reg  <= 1'b0;
      map_open_reg   <= 1'b0;
      map_close_reg  <= 1'b0;
      desc_valid_reg <= 1'b0;
      if (done_pipe_reg[2]) begin
        done_seen_reg <= 1'b1;
      end

      case (state_reg)
        S_IDLE: begin
          if (run_start) begin
            state_reg <= S_OBS;
            done_seen_reg <= 1'b0;
            map_frame_reg <= cut_frame_reg + 32'd2;
            pos_reg <= {`PK_WORD_W{1'b0}};
            grp_active_reg <= 1'b0;
            cut_reg <= 1'b0;
          end
        end

        // A run whose cutoff came before a slip produces no map.
        S_OBS: begin
          if (obs_done) begin
            discard_reg <= run_slip_reg || tb_slip;
            map_open_reg <= !(run_slip_reg || tb_slip);
            eqd_wait_reg <= 5'd0;
            eqd_count_reg <= 4'd0;
            state_reg <= S_EQD;
          end
        end

        // The window is open for a fixed time, so a gap in the update queue
        // does not end it early.
        S_EQD: begin
          eqd_wait_reg <= eqd_wait_reg + 1'b1;
          if (eqd_valid && eqd_ready) begin
            rec_valid_reg <= 1'b1;
            rec_data_reg  <= {`PK_RT_EQD, eqd_onu, 30'd0, eqd_value};
            eqd_count_reg <= eqd_count_reg + 1'b1;
          end
          if ((eqd_valid && eqd_ready && eqd_count_reg == EQD_LIMIT - 1'b1) ||
              eqd_wait_reg == EQD_WINDOW - 1'b1) begin
            state_reg <= S_NEXT;
          end
        end

        S_NEXT: begin
          if (grp_valid) begin
            grp_active_reg <= 1'b1;
            grp_onu_reg <= grp_data[31:24];
            grp_prof_reg <= grp_data[23:22];
            grp_len_reg <= grp_data[21:5];
            grp_left_reg <= grp_data[4:0];
            grp_ovh_reg <= prof_ovh[grp_data[23:22]*10+:10];
            state_reg <= S_CALC;
          end else if (all_drained) begin
            state_reg <= obs_valid ? S_OBST : S_CLOSE;
          end
        end

        S_CALC: begin
          pos_ovh_reg <= pos_reg + {7'd0, grp_ovh_reg};
          pos_end_reg <= pos_reg + grp_len_reg;
          room_reg <= obs_start - pos_reg;
          state_reg <= S_DECIDE;
        end

        // An obstacle closer than one overhead is stepped over. Otherwise a
        // burst opens here and ends at the obstacle if it does not fit before.
        S_DECIDE: begin
          if (obs_reached) begin
            state_reg <= S_OBST;
          end else begin
            rec_valid_reg <= 1'b1;
            rec_data_reg <= burst_rec(
                grp_onu_reg, grp_prof_reg, pos_reg, burst_fits ? grp_len_reg : room_reg
            );
            desc_start_reg <= pos_reg;
            desc_prof_reg <= grp_prof_reg;
            desc_onu_reg <= grp_onu_reg;
            desc_close_reg <= {1'b0, pos_reg};
            desc_kind_reg <= `PK_KIND_BURST;
            desc_head_reg <= 1'b1;
            desc_tail_reg <= 1'b1;
            desc_first_reg <= rec_next_index + 1'b1;
            desc_count_reg <= 5'd0;
            gpos_reg <= pos_ovh_reg;
            room_reg <= room_reg - {7'd0, grp_ovh_reg};
            split_reg <= !burst_fits;
            state_reg <= S_GRANT;
          end
        end

        // The descriptor leaves with the burst's last grant record, when the
        // number of records is known.
        S_GRANT: begin
          if (gf_valid) begin
            rec_valid_reg  <= 1'b1;
            desc_count_reg <= desc_count_reg + 1'b1;
            desc_last_reg  <= {1'b0, gpos_reg + (grant_fits ? left : room_reg) - 1'b1};
            if (!grant_fits || grant_last || (split_reg && (left == room_reg))) begin
              desc_valid_reg <= 1'b1;
            end
            if (grant_fits) begin
              rec_data_reg <= grant_rec(`PK_RT_GRANT, grp_onu_reg, gf_alloc, gpos_reg, left);
              gpos_reg <= gpos_reg + left;
              room_reg <= room_reg - left;
              grp_len_reg <= grp_len_reg - left;
              grp_left_reg <= grp_left_reg - 1'b1;
              cut_reg <= 1'b0;
              if (grant_last) begin
                grp_active_reg <= 1'b0;
                pos_reg <= gpos_reg + left;
                state_reg <= S_NEXT;
              end else if (split_reg && (left == room_reg)) begin
                state_reg <= S_OBST;
              end
            end else begin
              rec_data_reg <= grant_rec(`PK_RT_GRANT, grp_onu_reg, gf_alloc, gpos_reg, room_reg);
              cut_reg <= 1'b1;
              cut_left_reg <= left - room_reg;
              grp_len_reg <= grp_len_reg - room_reg;
              state_reg <= S_OBST;
            end
          end
        end

        // Pinned burst record here, its grant in the next cycle.
        S_OBST: begin
          pos_reg <= obs_end;
          pin_gstart_reg <= obs_end - obs_words;
          pin_words_reg <= obs_words;
          pin_alloc_reg <= obs_alloc;
          pin_onu_reg <= obs_onu;
          if (obs_pin) begin
            rec_valid_reg <= 1'b1;
            rec_data_reg <= burst_rec(obs_onu, obs_prof, obs_start, obs_end - obs_start);
            desc_valid_reg <= 1'b1;
            desc_start_reg <= obs_start;
            desc_prof_reg <= obs_prof;
            desc_onu_reg <= obs_onu;
            desc_close_reg <= {1'b0, obs_start};
            desc_kind_reg <= `PK_KIND_PINNED;
            desc_last_reg <= {1'b0, obs_end - 1'b1};
            desc_head_reg <= 1'b1;
            desc_tail_reg <= 1'b1;
            desc_first_reg <= rec_next_index + 1'b1;
            desc_count_reg <= 5'd1;
            state_reg <= S_PIN;
          end else begin
            // Window part: its grant record if the grant lies here, and one
            // descriptor for the strobes of the part.
            if (obs_window && obs_grant) begin
              rec_valid_reg <= 1'b1;
              rec_data_reg  <= window_rec(obs_prof, obs_onu, obs_words, {7'd0, obs_alloc});
            end
            desc_valid_reg <= obs_window;
            desc_start_reg <= obs_start;
            desc_prof_reg <= {`PK_PROF_W{1'b0}};
            desc_onu_reg <= obs_onu;
            desc_close_reg <= obs_last_start;
            desc_kind_reg <= obs_prof;
            desc_last_reg <= {1'b0, obs_end - 1'b1};
            desc_head_reg <= obs_head;
            desc_tail_reg <= obs_tail;
            desc_first_reg <= obs_grant ? rec_next_index : 10'd0;
            desc_count_reg <= 5'd0;
            state_reg <= grp_active_reg ? S_CALC : S_NEXT;
          end
        end

        S_PIN: begin
          rec_valid_reg <= 1'b1;
          rec_data_reg <= grant_rec(
              `PK_RT_PINNED, pin_onu_reg, pin_alloc_reg, pin_gstart_reg, pin_words_reg
          );
          state_reg <= grp_active_reg ? S_CALC : S_NEXT;
        end

        S_CLOSE: begin
          map_close_reg <= 1'b1;
          state_reg <= S_IDLE;
        end

        default: state_reg <= S_IDLE;
      endcase
    end
  end

  // DESCRIPTORS
  wire desc_out_valid;

  pk_plan_desc u_desc (
      .clk(clk),
      .rst(rst),
      .prof_gp(prof_gp),
      .prof_reset_lead(prof_reset_lead),
      .prof_open_lead(prof_open_lead),
      .prof_close_lag(prof_close_lag),
      .in_valid(desc_valid_reg),
      .in_start(desc_start_reg),
      .in_prof(desc_prof_reg),
      .in_onu(desc_onu_reg),
      .in_close_start(desc_close_reg),
      .in_kind(desc_kind_reg),
      .in_head(desc_head_reg),
      .in_tail(desc_tail_reg),
      .in_first(desc_first_reg),
      .in_count(desc_count_reg),
      .in_last(desc_last_reg),
      .out_valid(desc_out_valid),
      .out_data(burst_data)
  );

  // The FIFOs are sized for a whole frame and the DBA applies the split
  // reserve, so these are watched only by the checker.
  wire unused_ok = ^{
      cfg_ovh_max,
      cfg_profiles[255:240],
      cfg_profiles[191:176],
      cfg_profiles[127:112],
      cfg_profiles[63:48],
      obs_fill,
      obs_in_ready,
      grp_in_ready,
      gf_in_ready
  };

  // OUTPUTS
  assign rec_valid = rec_valid_reg && !discard_reg;
  assign rec_data = rec_data_reg;
  assign burst_valid = desc_out_valid && !discard_reg;
  assign map_open = map_open_reg;
  assign map_tag = map_frame_reg[`PK_TAG_W-1:0];
  assign map_frame = map_frame_reg;
  assign map_close = map_close_reg && !discard_reg;
  assign idle = (state_reg == S_IDLE);

endmodule
