// pk_range_upd alone, with EqD writes meeting the fetch of the same ONU.
`timescale 1ns / 1ps
`include "pk_defs.vh"

module tb_range_upd;

  localparam int NONU = `PK_NUM_ONU;
  localparam int CYCLES = 40000;
  localparam int HOT = 4;  // ONUs 0 to 3 take most of the traffic

  // CLOCK AND DUT
  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic                  rst = 1'b1;
  logic                  val_wr_en = 1'b0;
  logic [ `PK_ONU_W-1:0] val_wr_onu = '0;
  logic [ `PK_EQD_W-1:0] val_wr_data = '0;
  logic                  q_push = 1'b0;
  logic [ `PK_ONU_W-1:0] q_push_onu = '0;
  logic                  q_in_ready;
  logic                  pq_push = 1'b0;
  logic [ `PK_ONU_W-1:0] pq_push_onu = '0;
  logic                  pq_in_ready;
  logic [      NONU-1:0] want = '1;
  logic [      NONU-1:0] hold = '0;  // wanted but not to be sent yet
  logic                  fetch_drop;
  logic                  fetch_rng;
  logic [ `PK_ONU_W-1:0] fetch_onu;
  logic                  head_leave;
  logic                  head_sel;
  logic [ `PK_ONU_W-1:0] head_onu;
  logic                  send;
  logic                  map_open = 1'b0;
  logic                  eqd_valid;
  logic                  eqd_ready = 1'b0;
  logic [ `PK_ONU_W-1:0] eqd_onu;
  logic [ `PK_EQD_W-1:0] eqd_value;

  pk_range_upd dut (
      .clk        (clk),
      .rst        (rst),
      .val_wr_en  (val_wr_en),
      .val_wr_onu (val_wr_onu),
      .val_wr_data(val_wr_data),
      .q_push     (q_push),
      .q_push_onu (q_push_onu),
      .q_in_ready (q_in_ready),
      .pq_push    (pq_push),
      .pq_push_onu(pq_push_onu),
      .pq_in_ready(pq_in_ready),
      .want       (want),
      .sendable   (want & ~hold),
      .fetch_drop (fetch_drop),
      .fetch_rng  (fetch_rng),
      .fetch_onu  (fetch_onu),
      .head_leave (head_leave),
      .head_sel   (head_sel),
      .head_onu   (head_onu),
      .send       (send),
      .map_open   (map_open),
      .eqd_valid  (eqd_valid),
      .eqd_ready  (eqd_ready),
      .eqd_onu    (eqd_onu),
      .eqd_value  (eqd_value)
  );

  // MODEL
  // An update leaves with the value last written to its ONU before the cycle
  // it is sent in. Every ONU is written once before it is queued, because the
  // value RAM starts random.
  logic [`PK_EQD_W-1:0] value [NONU];
  int                   pending [NONU];
  bit                   written [NONU];
  int                   errors = 0;
  int                   sent = 0;
  int                   dropped = 0;
  int                   fwd_sent = 0;
  int                   held_cycles = 0;

  task automatic error(input string text);
    errors++;
    if (errors <= 10) $display("ERROR %0t: %s", $time, text);
  endtask

  always @(posedge clk) begin
    if (!rst) begin
      if (eqd_valid && map_open) error("eqd_valid while the map is open");
      if (eqd_valid && !want[eqd_onu]) error($sformatf("ONU %0d offered but not wanted", eqd_onu));
      if (eqd_valid && hold[eqd_onu]) error($sformatf("ONU %0d offered while held", eqd_onu));
      if (dut.head_here && want[head_onu] && hold[head_onu]) held_cycles++;
      if (send != (eqd_valid && eqd_ready)) error("send differs from the handshake");
      if (send) begin
        sent++;
        if (eqd_value != value[eqd_onu])
          error($sformatf("ONU %0d sent %0d, last written %0d", eqd_onu, eqd_value, value[eqd_onu]));
        if (pending[eqd_onu] == 0) error($sformatf("ONU %0d sent but not queued", eqd_onu));
        else pending[eqd_onu]--;
      end else if (head_leave) begin
        dropped++;
        if (want[head_onu]) error($sformatf("ONU %0d left the head while wanted", head_onu));
        if (pending[head_onu] == 0) error($sformatf("ONU %0d dropped but not queued", head_onu));
        else pending[head_onu]--;
      end
      if (fetch_drop) begin
        dropped++;
        if (pending[fetch_onu] == 0) error($sformatf("ONU %0d dropped but not queued", fetch_onu));
        else pending[fetch_onu]--;
      end
      if (dut.f2_valid_reg && (dut.f2_fwd_reg || dut.f2_hit)) fwd_sent++;
      if (q_push && q_in_ready) pending[q_push_onu]++;
      if (pq_push && pq_in_ready) pending[pq_push_onu]++;
      if (val_wr_en) begin
        value[val_wr_onu]   <= val_wr_data;
        written[val_wr_onu] = 1'b1;
      end
    end
  end

  // STIMULUS
  function automatic logic [`PK_ONU_W-1:0] pick_onu();
    if ($urandom_range(0, 7) != 0) return `PK_ONU_W'($urandom_range(0, HOT - 1));
    return `PK_ONU_W'($urandom_range(HOT, NONU - 1));
  endfunction

  task automatic write_onu(input logic [`PK_ONU_W-1:0] onu);
    val_wr_en   <= 1'b1;
    val_wr_onu  <= onu;
    val_wr_data <= `PK_EQD_W'($urandom);
  endtask

  int unsigned seed;
  logic [`PK_ONU_W-1:0] onu;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    foreach (pending[k]) pending[k] = 0;
    repeat (4) @(posedge clk);
    rst <= 1'b0;

    // Ranging results and ordinary updates, each queued one cycle after a
    // write of its ONU, and further writes to the same few ONUs in any cycle.
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      val_wr_en <= 1'b0;
      q_push    <= 1'b0;
      pq_push   <= 1'b0;
      onu = pick_onu();
      if ($urandom_range(0, 1) == 0) write_onu(onu);
      if (written[onu] && $urandom_range(0, 3) == 0 && q_in_ready) begin
        q_push     <= 1'b1;
        q_push_onu <= onu;
      end
      onu = pick_onu();
      if (written[onu] && $urandom_range(0, 9) == 0 && pq_in_ready) begin
        pq_push     <= 1'b1;
        pq_push_onu <= onu;
      end
      map_open  <= ($urandom_range(0, 19) == 0);
      eqd_ready <= ($urandom_range(0, 3) != 0);
      if ($urandom_range(0, 499) == 0) want[$urandom_range(0, HOT - 1)] <= 1'b0;
      if ($urandom_range(0, 99) == 0) want[$urandom_range(0, HOT - 1)] <= 1'b1;
      if ($urandom_range(0, 199) == 0) hold[$urandom_range(0, HOT - 1)] <= 1'b1;
      if ($urandom_range(0, 29) == 0) hold[$urandom_range(0, HOT - 1)] <= 1'b0;
    end

    // DRAIN
    @(posedge clk);
    val_wr_en <= 1'b0;
    q_push    <= 1'b0;
    pq_push   <= 1'b0;
    map_open  <= 1'b0;
    eqd_ready <= 1'b1;
    want      <= '1;
    hold      <= '0;
    repeat (2 * NONU + 20) @(posedge clk);
    foreach (pending[k]) if (pending[k] != 0) error($sformatf("ONU %0d has %0d updates left", k, pending[k]));
    if (sent < 1000) error($sformatf("only %0d updates sent", sent));
    if (fwd_sent == 0) error("no write met a fetch in flight");
    if (held_cycles == 0) error("no held update reached the head");
    $display("sent %0d, dropped %0d, carried along with the fetch %0d", sent, dropped, fwd_sent);
    if (errors == 0) $display("PASS range_upd");
    else $display("FAIL range_upd: %0d errors", errors);
    $finish;
  end

endmodule
