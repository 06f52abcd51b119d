module pk_csr_event_chk #(
    parameter NUM_FLAGS = 19,
    parameter NUM_COUNTERS = 32,
    parameter INC_W = 4
) (
    input logic                              clk,
    input logic                              rst,
    input logic [             NUM_FLAGS-1:0] flags,
    input logic [             NUM_FLAGS-1:0] flag_events,
    input logic [             NUM_FLAGS-1:0] flags_clear,
    input logic [             NUM_FLAGS-1:0] irq_en,
    input logic                              irq_level,
    input logic                              reg_wr,
    input logic                              is_counter,
    input logic [                       4:0] cnt_sel,
    input logic [   (NUM_COUNTERS-1)*32-1:0] counters,
    input logic [(NUM_COUNTERS-1)*INC_W-1:0] increments
);

  // FLAGS
  // An event sets its flag whatever the clearing write of the same cycle does.
  generate
    for (genvar f = 0; f < NUM_FLAGS; f++) begin : g_flag
      a_event_wins :
      assert property (@(posedge clk) disable iff (rst) flag_events[f] |=> flags[f]);

      a_no_set_without_event :
      assert property (@(posedge clk) disable iff (rst) !flags[f] ##1 flags[f] |-> $past(
          flag_events[f]
      ));
    end
  endgenerate

  // A write of ones clears flags, and the events of the same cycle set theirs.
  // Each next value is registered here, so the compare needs no $past.
  logic                 expect_valid_reg = 1'b0;
  logic [NUM_FLAGS-1:0] expect_flags_reg;

  always_ff @(posedge clk) begin
    expect_valid_reg <= !rst;
    expect_flags_reg <= (flags & ~flags_clear) | flag_events;
  end

  a_flag_update :
  assert property (@(posedge clk) disable iff (rst) expect_valid_reg |-> flags == expect_flags_reg);

  // COUNTERS
  // A write leaves the increment of its cycle, and a count stops at all ones.
  generate
    for (genvar c = 0; c < NUM_COUNTERS - 1; c++) begin : g_counter
      wire [31:0] value = counters[c*32+:32];
      wire [INC_W-1:0] inc = increments[c*INC_W+:INC_W];
      wire clear = reg_wr && is_counter && (cnt_sel == c);
      wire [32:0] sum = 33'(value) + 33'(inc);
      logic [31:0] expect_reg;

      always_ff @(posedge clk) begin
        expect_reg <= clear ? 32'(inc) : (sum[32] ? 32'hFFFF_FFFF : sum[31:0]);
      end

      a_counter_step :
      assert property (@(posedge clk) disable iff (rst) expect_valid_reg |-> value == expect_reg);
    end
  endgenerate

  // INTERRUPT
  a_irq_level :
  assert property (@(posedge clk) disable iff (rst) ##1 irq_level == $past(|(flags & irq_en)));


  // COVERAGE
  c_irq :
  cover property (@(posedge clk) disable iff (rst) irq_level);

endmodule

bind pk_csr_event pk_csr_event_chk #(
    .NUM_FLAGS   (NUM_FLAGS),
    .NUM_COUNTERS(NUM_COUNTERS),
    .INC_W       (INC_W)
) u_pk_csr_event_chk (
    .clk        (clk),
    .rst        (rst),
    .flags      (flags_reg),
    .flag_events(flag_ev_reg),
    .flags_clear(flags_clear),
    .irq_en     (irq_en_reg),
    .irq_level  (irq_level_reg),
    .reg_wr     (reg_wr),
    .is_counter (is_counter),
    .cnt_sel    (cnt_sel),
    .counters   (cnt_reg),
    .increments (cnt_inc_reg)
);
