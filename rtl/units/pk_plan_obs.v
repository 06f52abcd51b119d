// Obstacle list of a frame from the pinned slots and the quiet windows.
`include "pk_defs.vh"

module pk_plan_obs #(
    parameter QW_MAX   = 4,
    parameter PIN_WAIT = 0
) (
    input  wire                   clk,
    input  wire                   rst,
    input  wire                   start,
    input  wire [           39:0] prof_ovh,
    input  wire                   pin_valid,
    output wire                   pin_ready,
    input  wire [ `PK_WORD_W-1:0] pin_offset,
    input  wire [`PK_GRANT_W-1:0] pin_words,
    input  wire [`PK_ALLOC_W-1:0] pin_alloc,
    input  wire [  `PK_ONU_W-1:0] pin_onu,
    input  wire [ `PK_PROF_W-1:0] pin_prof,
    input  wire                   pin_last,
    input  wire                   qw_valid,
    output wire                   qw_ready,
    input  wire [ `PK_WORD_W-1:0] qw_start,
    input  wire [`PK_GRANT_W-1:0] qw_words,
    input  wire                   qw_last,
    input  wire [  `PK_QWI_W-1:0] qw_info,
    output wire                   obs_push,
    output wire [           74:0] obs_data,
    output wire                   done,
    output wire [ `PK_WORD_W-1:0] free_words,
    output wire [            5:0] obstacles,
    output wire [            5:0] pinned,
    output wire                   ev_pin_drop,
    output wire                   kept_valid,
    output wire [`PK_ALLOC_W-1:0] kept_alloc,
    output wire [`PK_GRANT_W-1:0] kept_words
);

  reg                   obs_push_reg;
  reg [           74:0] obs_data_reg;
  reg                   done_reg;
  reg [ `PK_WORD_W-1:0] free_words_reg;
  reg [            5:0] obstacles_reg;
  reg [            5:0] pinned_reg;
  reg                   ev_pin_drop_reg;
  reg                   kept_valid_reg;
  reg [`PK_ALLOC_W-1:0] kept_alloc_reg;
  reg [`PK_GRANT_W-1:0] kept_words_reg;

  assign obs_push = obs_push_reg;
  assign obs_data = obs_data_reg;
  assign done = done_reg;
  assign free_words = free_words_reg;
  assign obstacles = obstacles_reg;
  assign pinned = pinned_reg;
  assign ev_pin_drop = ev_pin_drop_reg;
  assign kept_valid = kept_valid_reg;
  assign kept_alloc = kept_alloc_reg;
  assign kept_words = kept_words_reg;

  // STATES
  localparam [3:0] S_IDLE = 4'd0;
  localparam [3:0] S_QW = 4'd1;
  localparam [3:0] S_PIN_WAIT = 4'd2;
  localparam [3:0] S_PIN_LEN = 4'd3;
  localparam [3:0] S_PIN_END = 4'd4;
  localparam [3:0] S_PIN_CHK = 4'd5;
  localparam [3:0] S_MERGE = 4'd6;
  localparam [3:0] S_TAIL = 4'd7;
  localparam [3:0] S_FREE = 4'd8;
  localparam [3:0] S_DONE = 4'd9;

  localparam [2:0] GRACE = 3'd4;  // cycles to wait for the first beat of a list
  localparam integer QI_W = $clog2(QW_MAX + 1);

  reg  [            3:0] state_reg;
  reg  [            2:0] wait_reg;
  reg                    first_reg;

  // QUIET WINDOWS
  reg  [ `PK_WORD_W-1:0] qw_s_reg                                          [0:QW_MAX-1];
  reg  [ `PK_WORD_W-1:0] qw_e_reg                                          [0:QW_MAX-1];
  reg  [  `PK_QWI_W-1:0] qw_i_reg                                          [0:QW_MAX-1];
  reg  [       QI_W-1:0] qw_count_reg;
  reg  [       QI_W-1:0] qw_ptr_reg;

  // PINNED SLOT UNDER TEST
  reg  [ `PK_WORD_W-1:0] p_off_reg;
  reg  [`PK_GRANT_W-1:0] p_words_reg;
  reg  [`PK_ALLOC_W-1:0] p_alloc_reg;
  reg  [  `PK_ONU_W-1:0] p_onu_reg;
  reg  [ `PK_PROF_W-1:0] p_prof_reg;
  reg                    p_last_reg;
  reg  [ `PK_WORD_W-1:0] p_len_reg;
  reg  [ `PK_WORD_W-1:0] p_end_reg;
  reg                    p_drop_reg;

  reg  [ `PK_WORD_W-1:0] used_reg;

  wire                   take_qw = (state_reg == S_QW) && qw_valid;
  wire                   take_pin = (state_reg == S_PIN_WAIT) && pin_valid;
  wire                   qw_room = (qw_count_reg != QW_MAX[QI_W-1:0]);

  assign qw_ready  = (state_reg == S_QW);
  assign pin_ready = (state_reg == S_PIN_WAIT);

  wire qw_keep = take_qw && qw_room && (qw_words != {`PK_GRANT_W{1'b0}});

  wire [9:0] p_ovh = prof_ovh[p_prof_reg*10+:10];
  wire qw_pending = (qw_ptr_reg != qw_count_reg);
  wire [`PK_WORD_W-1:0] qw_head_s = qw_s_reg[qw_ptr_reg[$clog2(QW_MAX)-1:0]];
  wire [`PK_WORD_W-1:0] qw_head_e = qw_e_reg[qw_ptr_reg[$clog2(QW_MAX)-1:0]];
  wire [`PK_QWI_W-1:0] qw_head_i = qw_i_reg[qw_ptr_reg[$clog2(QW_MAX)-1:0]];

  // OVERLAP WITH ANY QUIET WINDOW
  reg overlap;
  integer i;
  always @(*) begin
    overlap = 1'b0;
    for (i = 0; i < QW_MAX; i = i + 1) begin
      if ((i < qw_count_reg) && (p_off_reg < qw_e_reg[i]) && (qw_s_reg[i] < p_end_reg)) begin
        overlap = 1'b1;
      end
    end
  end

  // CONTROL
  always @(posedge clk) begin
    if (rst) begin
      state_reg <= S_IDLE;
      wait_reg <= 3'd0;
      first_reg <= 1'b0;
      qw_count_reg <= {QI_W{1'b0}};
      qw_ptr_reg <= {QI_W{1'b0}};
      used_reg <= {`PK_WORD_W{1'b0}};
      obstacles_reg <= 6'd0;
      pinned_reg <= 6'd0;
      free_words_reg <= {`PK_WORD_W{1'b0}};
      done_reg <= 1'b0;
      obs_push_reg <= 1'b0;
      ev_pin_drop_reg <= 1'b0;
      kept_valid_reg <= 1'b0;
      p_last_reg <= 1'b0;
      p_drop_reg <= 1'b0;
    end else begin
      done_reg <= 1'b0;
      obs_push_reg <= 1'b0;
      ev_pin_drop_reg <= 1'b0;
      kept_valid_reg <= 1'b0;
      case (state_reg)
        S_IDLE: begin
          if (start) begin
            state_reg <= S_QW;
            wait_reg <= 3'd0;
            first_reg <= 1'b1;
            qw_count_reg <= {QI_W{1'b0}};
            qw_ptr_reg <= {QI_W{1'b0}};
            used_reg <= {`PK_WORD_W{1'b0}};
            obstacles_reg <= 6'd0;
            pinned_reg <= 6'd0;
          end
        end

        // The window list always comes, an empty one as a single beat of no words.
        S_QW: begin
          if (qw_keep) begin
            qw_count_reg <= qw_count_reg + 1'b1;
            used_reg <= used_reg + qw_words;
          end
          if (take_qw && qw_last) begin
            state_reg <= S_PIN_WAIT;
            first_reg <= 1'b1;
            wait_reg  <= 3'd0;
          end
        end

        // A beat of zero words carries no grant and may only end the list.
        S_PIN_WAIT: begin
          if (take_pin && (pin_words == {`PK_GRANT_W{1'b0}})) begin
            first_reg <= 1'b0;
            if (pin_last) begin
              state_reg <= S_TAIL;
            end
          end else if (take_pin) begin
            first_reg  <= 1'b0;
            p_last_reg <= pin_last;
            state_reg  <= S_PIN_LEN;
          end else if (first_reg && (PIN_WAIT == 0)) begin
            wait_reg <= wait_reg + 1'b1;
            if (wait_reg == GRACE) begin
              state_reg <= S_TAIL;
            end
          end
        end

        S_PIN_LEN: state_reg <= S_PIN_END;

        S_PIN_END: state_reg <= S_PIN_CHK;

        S_PIN_CHK: begin
          p_drop_reg <= overlap;
          state_reg  <= S_MERGE;
        end

        // Quiet windows that start first go ahead of the pinned_reg burst.
        S_MERGE: begin
          if (qw_pending && (qw_head_s <= p_off_reg)) begin
            obs_push_reg <= 1'b1;
            qw_ptr_reg <= qw_ptr_reg + 1'b1;
            obstacles_reg <= obstacles_reg + 1'b1;
          end else begin
            if (p_drop_reg) begin
              ev_pin_drop_reg <= 1'b1;
            end else begin
              obs_push_reg <= 1'b1;
              kept_valid_reg <= 1'b1;
              obstacles_reg <= obstacles_reg + 1'b1;
              pinned_reg <= pinned_reg + 1'b1;
              used_reg <= used_reg + p_len_reg;
            end
            state_reg <= p_last_reg ? S_TAIL : S_PIN_WAIT;
          end
        end

        S_TAIL: begin
          if (qw_pending) begin
            obs_push_reg <= 1'b1;
            qw_ptr_reg <= qw_ptr_reg + 1'b1;
            obstacles_reg <= obstacles_reg + 1'b1;
          end else begin
            state_reg <= S_FREE;
          end
        end

        S_FREE: begin
          free_words_reg <= `PK_FRAME_WORDS - used_reg;
          state_reg <= S_DONE;
        end

        S_DONE: begin
          done_reg  <= 1'b1;
          state_reg <= S_IDLE;
        end

        default: state_reg <= S_IDLE;
      endcase
    end
  end

  // DATA
  always @(posedge clk) begin
    if (qw_keep) begin
      qw_s_reg[qw_count_reg[$clog2(QW_MAX)-1:0]] <= qw_start;
      qw_e_reg[qw_count_reg[$clog2(QW_MAX)-1:0]] <= qw_start + qw_words;
      qw_i_reg[qw_count_reg[$clog2(QW_MAX)-1:0]] <= qw_info;
    end

    if (take_pin) begin
      p_off_reg   <= pin_offset;
      p_words_reg <= pin_words;
      p_alloc_reg <= pin_alloc;
      p_onu_reg   <= pin_onu;
      p_prof_reg  <= pin_prof;
    end

    kept_alloc_reg <= p_alloc_reg;
    kept_words_reg <= p_words_reg;

    if (state_reg == S_PIN_LEN) begin
      p_len_reg <= {7'd0, p_ovh} + p_words_reg;
    end

    if (state_reg == S_PIN_END) begin
      p_end_reg <= p_off_reg + p_len_reg;
    end

    // Entry: window part flags, kind, start, end, payload words, allocation,
    // ONU, profile. A window part carries its grant word, answer length and
    // window kind in the last three.
    if (qw_pending && (state_reg == S_TAIL || (state_reg == S_MERGE && qw_head_s <= p_off_reg)))
    begin
      obs_data_reg <= {
        qw_head_i[`PK_QWI_HEAD],
        qw_head_i[`PK_QWI_TAIL],
        qw_head_i[`PK_QWI_GRANT],
        1'b0,
        qw_head_s,
        qw_head_e,
        qw_head_i[`PK_QWI_GWORD],
        qw_head_i[`PK_QWI_BLEN],
        qw_head_i[`PK_QWI_ONU],
        qw_head_i[`PK_QWI_KIND]
      };
    end else if (state_reg == S_MERGE) begin
      obs_data_reg <= {
        3'b000, 1'b1, p_off_reg, p_end_reg, p_words_reg, p_alloc_reg, p_onu_reg, p_prof_reg
      };
    end
  end

endmodule
