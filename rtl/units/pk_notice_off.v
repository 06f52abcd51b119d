// Notice port sink used when the notice queue is left out.
`include "pk_defs.vh"

module pk_notice_off (
    input  wire                    clk,
    input  wire                    rst,
    input  wire                    sys_ready,
    input  wire                    s_ntc_tvalid,
    output wire                    s_ntc_tready,
    input  wire [`PK_STREAM_W-1:0] s_ntc_tdata
);

  // Every beat is taken and dropped once the RAM sweep has ended.
  assign s_ntc_tready = sys_ready;

  /* verilator lint_off UNUSEDSIGNAL */
  // Clock, reset and payload are unused because nothing is stored.
  wire unused_inputs = clk ^ rst ^ s_ntc_tvalid ^ (^s_ntc_tdata);
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
