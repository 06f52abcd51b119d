module pk_csr_event_chk #(
    parameter NUM_FLAGS = 19
) (
    input logic                 clk,
    input logic                 rst,
    input logic [NUM_FLAGS-1:0] flags,
    input logic [NUM_FLAGS-1:0] flag_events,
    input logic [NUM_FLAGS-1:0] irq_en,
    input logic                 irq_level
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

  // INTERRUPT
  a_irq_level :
  assert property (@(posedge clk) disable iff (rst) ##1 irq_level == $past(|(flags & irq_en)));


  // COVERAGE
  c_irq :
  cover property (@(posedge clk) disable iff (rst) irq_level);

endmodule

bind pk_csr_event pk_csr_event_chk #(
    .NUM_FLAGS(NUM_FLAGS)
) u_pk_csr_event_chk (
    .clk        (clk),
    .rst        (rst),
    .flags      (flags_reg),
    .flag_events(flag_ev_reg),
    .irq_en     (irq_en_reg),
    .irq_level  (irq_level_reg)
);
