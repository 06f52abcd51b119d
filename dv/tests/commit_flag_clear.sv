  // A write clearing SWAPPED aimed at the swap cycle of a commit. The crossing latency is
  // measured with TIME_FRAME reads, then each trial aims the write at a different offset
  // from word 0 of the superframe. A clear applied before the swap must leave SWAPPED set,
  // and one applied well after the flag was raised must clear it.
  task automatic test_commit_flag_clear();
    localparam int TRIALS = 10;
    int aims[TRIALS] = '{-12, -6, -2, 0, 2, 4, 6, 8, 14, 24};
    int ready;
    longint latency_min = 1 << 30;
    longint latency_max = 0;
    longint latency;
    longint lead_min = 1 << 30;
    bit [31:0] frame_number;
    bit [31:0] frame_cycle;
    bit [31:0] value;

    start_up();
    population(4, 1, 100, 8, 1'b1, ready);
    wait_frame(ready);

    // crossing latency from the address handshake to the clk side
    for (int i = 0; i < 16; i++) begin
      longint issued;
      longint taken;
      issued = cycle;
      reg_read(REG_TIME_FRAME, frame_number);
      taken = axil.addr_accept_cycle;
      reg_read(REG_TIME_CYCLE, frame_cycle);
      latency = frame_start(frame_number) + frame_cycle - taken;
      if (latency < latency_min) latency_min = latency;
      if (latency > latency_max) latency_max = latency;
      if (taken - issued < lead_min) lead_min = taken - issued;
      wait_cycles(5 + i);
    end
    note($sformatf("read crossing %0d to %0d cycles after the address handshake", latency_min, latency_max));

    $display("aim  reached  SWAPPED after the clear");
    for (int k = 0; k < TRIALS; k++) begin
      longint target;
      longint reached;
      int sf;
      commit_start();
      sf = commit_sf;
      target = frame_start(sf) + aims[k] - (latency_min + latency_max) / 2;
      while (cycle < target - lead_min) @(posedge clk);
      reg_write(REG_FLAGS, 1 << FL_SWAPPED);
      reached = axil.addr_accept_cycle + (latency_min + latency_max) / 2 - frame_start(sf);
      epoch_push(sf);
      do begin
        wait_cycles(300);
        reg_read(REG_CTRL, value);
      end while (value[0] && tb_frame < sf + 2);
      if (value[0]) fail("commit pending two frames after its swap");
      flags_read(value);
      $display("%3d  %7d  %0d", aims[k], reached, value[FL_SWAPPED]);
      if (reached + (latency_max - latency_min) < 0 && !value[FL_SWAPPED])
        fail($sformatf("SWAPPED clear after a clearing write applied %0d cycles before the swap", -reached));
      if (reached - (latency_max - latency_min) > 8 && value[FL_SWAPPED])
        fail($sformatf("SWAPPED still set after a clearing write applied %0d cycles after the swap", reached));
      reg_write(REG_FLAGS, 1 << FL_SWAPPED);
    end
  endtask
