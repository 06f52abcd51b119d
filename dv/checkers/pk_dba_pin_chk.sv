// Assertions on the pinned grant table of the DBA.
module pk_dba_pin_chk (
    input logic        clk,
    input logic        rst,
    input logic        clear,
    input logic        load_valid,
    input logic        slot_free,
    input logic [31:0] used
);

  a_load_room :
  assert property (@(posedge clk) disable iff (rst) load_valid |-> slot_free);

  a_clear_empties :
  assert property (@(posedge clk) disable iff (rst) clear |=> (used == 32'd0));

  a_no_load_with_clear :
  assert property (@(posedge clk) disable iff (rst) !(clear && load_valid));

endmodule

bind pk_dba_pin pk_dba_pin_chk u_pk_dba_pin_chk (
    .clk       (clk),
    .rst       (rst),
    .clear     (clear),
    .load_valid(load_valid),
    .slot_free (!used_reg[fill_reg]),
    .used      (used_reg)
);
