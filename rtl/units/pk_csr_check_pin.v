// Pinned slot rules of the commit check and the OFFSET order of the slots.
`include "pk_defs.vh"

/* verilator lint_off UNUSEDSIGNAL */  // the rules read only some fields of a slot
module pk_csr_check_pin (
    input  wire                                clk,
    input  wire                                rst,
    input  wire                                start,
    input  wire                                pin_pass,
    input  wire                                sort_pass,
    input  wire                                ovl_pass,
    input  wire [                         5:0] issue,        // slot counter of the sequence
    input  wire [       `PK_NUM_PINNED*64-1:0] pinned,
    input  wire [                        39:0] overhead,
    input  wire                                entry_valid,
    input  wire [             `PK_ALLOC_W-1:0] entry_alloc,
    input  wire                                entry_en,
    input  wire [               `PK_ONU_W-1:0] entry_onu,
    input  wire [                         1:0] entry_prof,
    output wire [`PK_NUM_PINNED*`PK_PIN_W-1:0] pin_order,
    output wire [                         5:0] pin_count,
    output wire [`PK_NUM_PINNED*`PK_ONU_W-1:0] pin_onu,
    output wire [        `PK_NUM_PINNED*2-1:0] pin_prof,
    output wire [                        31:0] acc_pin,
    output wire                                pfr_fail,
    output wire [                         4:0] pfr_index,
    output wire                                ovl_fail,
    output wire [                         4:0] ovl_index
);
  /* verilator lint_on UNUSEDSIGNAL */

  localparam [18:0] FRAME_END = `PK_FRAME_WORDS;
  localparam integer PINS = `PK_NUM_PINNED;
  localparam integer PIN_AW = $clog2(PINS);

  integer i;

  // PINNED SLOT FIELDS
  wire [`PK_WORD_W-1:0] pin_offset[0:PINS-1];
  wire [`PK_WORD_W-1:0] pin_size[0:PINS-1];
  wire [`PK_ALLOC_W-1:0] pin_alloc[0:PINS-1];
  wire [PINS-1:0] pin_en;

  genvar s;
  generate
    for (s = 0; s < PINS; s = s + 1) begin : g_pin
      assign pin_offset[s] = pinned[s*64+0+:17];
      assign pin_en[s]     = pinned[s*64+31];
      assign pin_size[s]   = pinned[s*64+32+:17];
      assign pin_alloc[s]  = pinned[s*64+52+:10];
    end
  endgenerate

  // Allocation enable and ONU profile of each slot, taken as the SLA pass goes by.
  reg [PINS-1:0] pin_alloc_en_reg;
  reg [1:0] pin_prof_reg[0:PINS-1];
  reg [`PK_ONU_W-1:0] pin_onu_reg[0:PINS-1];

  always @(posedge clk) begin
    for (i = 0; i < PINS; i = i + 1) begin
      if (entry_valid && (entry_alloc == pin_alloc[i])) begin
        pin_alloc_en_reg[i] <= entry_en;
        pin_prof_reg[i]     <= entry_prof;
        pin_onu_reg[i]      <= entry_onu;
      end
    end
  end

  generate
    for (s = 0; s < PINS; s = s + 1) begin : g_pin_out
      assign pin_onu[s*`PK_ONU_W+:`PK_ONU_W] = pin_onu_reg[s];
      assign pin_prof[s*2+:2]                = pin_prof_reg[s];
    end
  endgenerate

  // PIN PASS
  // The same pipeline runs twice: over the slots in slot order for the sums and ranks, then over
  // them in OFFSET order for the overlap test.
  reg               ord_v_reg;
  reg  [       4:0] ord_pos_reg;
  reg  [       4:0] ord_slot_reg;
  reg  [       4:0] order_reg                                                       [0:PINS-1];

  wire [       4:0] pin_step = ovl_pass ? ord_slot_reg : issue[4:0];
  wire [       4:0] pin_pos = ovl_pass ? ord_pos_reg : issue[4:0];
  wire              pin_issue = ovl_pass ? ord_v_reg : (pin_pass && !issue[PIN_AW]);
  wire [PIN_AW-1:0] pin_index = pin_step[PIN_AW-1:0];

  reg               p1_v_reg;
  reg  [       4:0] p1_s_reg;
  reg  [       4:0] p1_pos_reg;
  reg               p1_en_reg;
  reg               p1_alloc_en_reg;
  reg  [      16:0] p1_off_reg;
  reg  [      17:0] p1_len_reg;
  reg               p2_v_reg;
  reg  [       4:0] p2_s_reg;
  reg               p2_en_reg;
  reg               p2_alloc_en_reg;
  reg  [      18:0] p2_end_reg;
  reg  [      31:0] acc_pin_reg;
  reg  [       5:0] pin_cnt_reg;
  reg               pfr_fail_reg;
  reg  [       4:0] pfr_idx_reg;

  always @(posedge clk) begin
    if (rst || start) begin
      ord_v_reg <= 1'b0;
      p1_v_reg  <= 1'b0;
      p2_v_reg  <= 1'b0;
    end else begin
      ord_v_reg <= ovl_pass && !issue[PIN_AW];
      p1_v_reg  <= pin_issue;
      p2_v_reg  <= p1_v_reg;
    end
    ord_pos_reg <= issue[4:0];
    ord_slot_reg <= order_reg[issue[PIN_AW-1:0]];
    p1_s_reg <= pin_step;
    p1_pos_reg <= pin_pos;
    p1_en_reg <= pin_en[pin_index];
    p1_alloc_en_reg <= pin_alloc_en_reg[pin_index];
    p1_off_reg <= pin_offset[pin_index];
    p1_len_reg <= {8'd0, overhead[pin_prof_reg[pin_index]*10+:10]} + {1'b0, pin_size[pin_index]};
    p2_s_reg <= p1_s_reg;
    p2_en_reg <= p1_en_reg;
    p2_alloc_en_reg <= p1_alloc_en_reg;
    p2_end_reg <= {2'b00, p1_off_reg} + {1'b0, p1_len_reg};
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
  // Each slot of the pin pass is compared with every slot at once.
  reg [4:0] rank_reg[0:PINS-1];
  reg [PINS-1:0] ahead_vec;
  wire [17:0] p1_key = {!p1_en_reg, p1_off_reg};

  always @(*) begin
    for (i = 0; i < PINS; i = i + 1) begin
      ahead_vec[i] = (p1_key < {!pin_en[i], pin_offset[i]}) ||
                     ((p1_key == {!pin_en[i], pin_offset[i]}) && (p1_s_reg < i[4:0]));
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < PINS; i = i + 1) begin
      if (rst || start) rank_reg[i] <= 5'd0;
      else if (pin_pass && p1_v_reg && ahead_vec[i]) rank_reg[i] <= rank_reg[i] + 1'b1;
    end
  end

  // PIN ORDER
  // The ranks are a permutation, so one slot a cycle fills every entry.
  wire [4:0] sort_slot = issue[4:0];

  always @(posedge clk) begin
    if (sort_pass) order_reg[rank_reg[sort_slot[PIN_AW-1:0]][PIN_AW-1:0]] <= sort_slot;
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

  // RESULTS
  genvar k;
  generate
    for (k = 0; k < PINS; k = k + 1) begin : g_order
      assign pin_order[k*5+:5] = order_reg[k];
    end
  endgenerate

  assign pin_count = pin_cnt_reg;
  assign acc_pin   = acc_pin_reg;
  assign pfr_fail  = pfr_fail_reg;
  assign pfr_index = pfr_idx_reg;
  assign ovl_fail  = ovl_fail_reg;
  assign ovl_index = ovl_idx_reg;

endmodule
