module pk_sb_test;
  import pk_ref_pkg::*;

  localparam int LAST_FRAME = 16;
  localparam int STALL_FRAME = 13;  // map held back until its abort point

  bit clk = 0;
  bit rst = 1;
  always #1 clk = ~clk;

  bit        frame_strobe, frame_strobe_lane;
  bit        rpt_valid, rpt_ready;
  bit [63:0] rpt_data;
  bit        map_valid, map_ready, map_last;
  bit [63:0] map_data;
  bit        brx_reset, brx_reset_lane, brx_open, brx_open_lane, brx_close, brx_close_lane;
  bit [1:0]  brx_profile;

  pk_sb sb (
      .clk(clk),
      .rst(rst),
      .frame_strobe(frame_strobe),
      .frame_strobe_lane(frame_strobe_lane),
      .s_rpt_tvalid(rpt_valid),
      .s_rpt_tready(rpt_ready),
      .s_rpt_tdata(rpt_data),
      .s_ntc_tvalid(1'b0),
      .s_ntc_tready(1'b0),
      .s_ntc_tdata(64'd0),
      .m_map_tvalid(map_valid),
      .m_map_tready(map_ready),
      .m_map_tdata(map_data),
      .m_map_tlast(map_last),
      .brx_reset(brx_reset),
      .brx_reset_lane(brx_reset_lane),
      .brx_profile(brx_profile),
      .brx_lock_open(brx_open),
      .brx_lock_open_lane(brx_open_lane),
      .brx_lock_close(brx_close),
      .brx_lock_close_lane(brx_close_lane),
      .phy_meas_valid(1'b0),
      .phy_meas_word(17'd0),
      .phy_meas_bit(5'd0),
      .phy_energy(2'd0),
      .s_axil_aclk(1'b0),
      .s_axil_awaddr(12'd0),
      .s_axil_awvalid(1'b0),
      .s_axil_awready(1'b0),
      .s_axil_wdata(32'd0),
      .s_axil_wvalid(1'b0),
      .s_axil_wready(1'b0),
      .s_axil_bresp(2'd0),
      .s_axil_bvalid(1'b0),
      .s_axil_bready(1'b0)
  );

  // STAND-IN FOR THE BLOCK
  // A second model drives the scoreboard's ports, so a clean run must give no
  // error and each injected fault must be caught.
  pk_ref_model  golden = new();
  int           fault;
  longint       cycle = 0;
  int unsigned  frame = 0;
  longint       cycle0;
  longint       next_cycle0 = 2000;
  int           phase = 2;
  ref_map       sending;
  int           beat_index;
  bit [63:0]    sent[$];
  bit           aborting;
  ref_strobe_t  pending[3][$];
  int           seed = 1;

  function automatic void configure(pk_ref_model m);
    bit [127:0] sla_entry;
    m.ref_set_profile(1, {8'd150, 8'd24, 8'd40, 8'd16}, {16'd0, 8'd30, 8'd20});
    m.ref_write_onu(1, {3'd0, 5'd1, 6'd0, 10'd16, 2'd0, 2'd1, 2'd0, 2'd2, 10'd0, 22'd1234});
    m.ref_write_onu(2, {3'd0, 5'd1, 6'd0, 10'd32, 2'd0, 2'd0, 2'd0, 2'd2, 10'd0, 22'd5678});
    sla_entry = '0;
    sla_entry[127] = 1;
    sla_entry[103:96] = 1;
    sla_entry[95:88] = 1;
    sla_entry[80:64] = 5000;
    sla_entry[54:32] = 100 * 64;
    sla_entry[22:0] = 672;
    m.ref_write_sla(16, sla_entry);
    sla_entry[103:96] = 2;
    sla_entry[95:88] = 2;
    sla_entry[80:64] = 3000;
    sla_entry[54:32] = 0;
    sla_entry[22:0] = 0;
    m.ref_write_sla(32, sla_entry);
    m.ref_commit();
  endfunction

  function automatic bit [63:0] report(int alloc, int onu, int tag, int occupancy);
    return {8'd0, 24'(occupancy), 5'd0, 3'(tag), 8'(onu), 4'd0, 12'(alloc)};
  endfunction

  always @(posedge clk) begin
    if (!rst) begin
      longint fcycle;

      // handshakes of this edge
      if (rpt_valid && rpt_ready) rpt_valid <= 0;
      if (map_valid && map_ready) begin
        sent.push_back(map_data);
        if (map_last) begin
          if (aborting) golden.ref_map_aborted(sending.frame);
          else begin
            golden.ref_map_delivered(sending.frame);
            foreach (sending.strobes[i])
              pending[sending.strobes[i].kind].push_back(sending.strobes[i]);
          end
          sending = null;
        end
        map_valid <= 0;
      end

      // time base, one cycle ahead of the outputs
      frame_strobe <= 0;
      if (cycle + 1 == next_cycle0 && frame < LAST_FRAME) begin
        phase = (phase + 1) % 3;
        frame++;
        cycle0 = cycle + 1;
        next_cycle0 = cycle0 + ((phase == 0) ? 66666 : 66667);
        frame_strobe <= 1;
        frame_strobe_lane <= (phase == 1);
        golden.ref_frame_start(frame, cycle0, phase);
      end
      fcycle = cycle + 1 - cycle0;
      if (frame != 0 && fcycle == golden.ref_cutoff()) void'(golden.ref_run(frame));

      // reports at fixed frame cycles
      if (frame != 0 && (fcycle == 20000 || fcycle == 55000)) begin
        rpt_data <= report(16, 1, frame % 8, 3000);
        rpt_valid <= 1;
        void'(golden.ref_report(report(16, 1, frame % 8, 3000), frame, int'(fcycle)));
      end else if (frame != 0 && fcycle == 20001) begin
        rpt_data <= report(32, 2, (frame - 1) % 8, 10000);
        rpt_valid <= 1;
        void'(golden.ref_report(report(32, 2, (frame - 1) % 8, 10000), frame, int'(fcycle)));
      end
      rpt_ready <= 1;

      // map stream
      if (sending == null && golden.maps.size() != 0 && (!map_valid || map_ready)) begin
        sending = golden.maps[0];
        beat_index = 0;
        sent.delete();
        aborting = 0;
      end
      if (sending != null && (!map_valid || map_ready)) begin
        if (cycle + 1 >= sending.abort_cycle && !aborting) begin
          aborting = 1;
          map_data <= {4'hF, 1'b1, 11'd0, 16'(sent.size() == 0 ? 0 : sent.size() - 1),
                       ref_crc32(sent)};
          map_last <= 1;
          map_valid <= 1;
        end else if (!aborting && beat_index < sending.beats.size()) begin
          bit [63:0] beat;
          beat = sending.beats[beat_index];
          if (fault == 1 && sending.frame == 12 && beat_index == 3) beat[0] = ~beat[0];
          map_data <= beat;
          map_last <= (beat_index == sending.beats.size() - 1);
          map_valid <= 1;
          beat_index++;
        end
      end
      seed = seed * 1103515245 + 12345;
      map_ready <= seed[16];
      if (sending != null)
        if (sending.frame == STALL_FRAME) map_ready <= cycle + 1 >= sending.abort_cycle;

      // strobes for the next cycle
      brx_reset <= 0;
      brx_open <= 0;
      brx_close <= 0;
      brx_profile <= 0;
      for (int k = 0; k < 3; k++) begin
        if (pending[k].size() != 0) begin
          ref_strobe_t s;
          longint at;
          s = pending[k][0];
          at = s.cycle + ((fault == 2 && k == 1 && s.frame == 14) ? 1 : 0);
          if (at == cycle + 1) begin
            void'(pending[k].pop_front());
            if (k == 0) begin
              brx_reset <= 1;
              brx_reset_lane <= s.lane;
              brx_profile <= s.profile;
            end else if (k == 1) begin
              brx_open <= 1;
              brx_open_lane <= s.lane;
            end else begin
              brx_close <= 1;
              brx_close_lane <= s.lane;
            end
          end
        end
      end
    end
    cycle++;
  end

  initial begin
    int errors;
    if (!$value$plusargs("fault=%d", fault)) fault = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    repeat (10) @(posedge clk);
    rst <= 0;
    @(posedge clk);
    configure(golden);
    configure(sb.model);
    // The stand-in drives no delimiters, so the scoreboard's monitor must not suspend for
    // missing bursts.
    sb.model.ref_write_reg(12'h0BC, 32'h0);
    while (frame < LAST_FRAME || cycle < next_cycle0) begin
      @(posedge clk);
      if (cycle > 2_000_000) begin
        $display("FAIL sb_test: watchdog");
        $fatal(1);
      end
    end
    errors = sb.final_check();
    if (sb.maps_delivered < 4 || sb.maps_aborted != 1 || sb.strobes_checked < 20) begin
      $display("FAIL sb_test: too little checked (%0d maps, %0d aborts, %0d strobes)",
               sb.maps_delivered, sb.maps_aborted, sb.strobes_checked);
      $fatal(1);
    end
    if ((fault == 0) != (errors == 0)) begin
      $display("FAIL sb_test: fault %0d gave %0d errors", fault, errors);
      $fatal(1);
    end
    $display("PASS sb_test");
    $finish;
  end

endmodule
