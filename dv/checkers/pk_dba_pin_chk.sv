// Assertions on the pinned grant table of the DBA.
module pk_dba_pin_chk (
    input logic        clk,
    input logic        rst,
    input logic        clear,
    input logic        load_valid,
    input logic        load_new,
    input logic        slot_free,
    input logic [31:0] used,
    input logic [31:0] hit
);

  a_load_room :
  assert property (@(posedge clk) disable iff (rst) load_new |-> slot_free);

  a_clear_empties :
  assert property (@(posedge clk) disable iff (rst) clear |=> (used == 32'd0));

  a_no_load_with_clear :
  assert property (@(posedge clk) disable iff (rst) !(clear && load_valid));

  // Loads merge by allocation, so an allocation has at most one entry.
  a_one_hit :
  assert property (@(posedge clk) disable iff (rst) !$past(rst) |-> $onehot0(hit));

endmodule

bind pk_dba_pin pk_dba_pin_chk u_pk_dba_pin_chk (
    .clk       (clk),
    .rst       (rst),
    .clear     (clear),
    .load_valid(load_valid),
    .load_new  (load_valid_reg && !load_merge),
    .slot_free (!used_reg[fill_reg]),
    .used      (used_reg),
    .hit       (hit_reg)
);
