  // Ranging at the largest equalization delay, with windows of two parts. ONU 0 needs
  // exactly EQD_MAX and is ranged, ONU 1 needs one bit more and fails on every retry, ONU 2
  // needs 0.
  task automatic test_range_max();
    localparam int EQD_MAX = 1600000;
    localparam int RETRY = 2;
    bit [31:0] value;
    int granted = -1;

    start_up();
    window_config(EQD_MAX, 24, 26000, 0, RETRY);
    onu_delay(0, EQD_MAX);
    onu_delay(1, EQD_MAX + 1);
    onu_delay(2, 0);
    pop.meas_on = 1'b1;
    onus_ranging(0, 3, 1, 0);
    for (int o = 0; o < 3; o++) begin
      sla_set(o, 0, 64 * 200, 20000, 8, o);
      pop.load[o] = 64 * 150;
    end
    watch_clear(0, 2);
    commit_ok();

    wait_onu_state(0, OST_SERVICE, 16, "in service");
    wait_onu_state(1, OST_FAILED, 24, "failed");
    wait_onu_state(2, OST_SERVICE, 16, "in service");
    wait_frame(tb_frame + 4);
    note($sformatf("%0d windows, %0d ranged, %0d failures", sb.model.n_windows, sb.model.n_ranged,
                   sb.model.n_range_fail));

    if (sb.model.onu_eqd[0] != EQD_MAX) fail($sformatf("ONU 0 EqD %0d, expected %0d", sb.model.onu_eqd[0], EQD_MAX));
    if (sb.model.onu_eqd[2] != 0) fail($sformatf("ONU 2 EqD %0d, expected 0", sb.model.onu_eqd[2]));
    if (sb.model.n_windows != 4) fail($sformatf("%0d ranging windows, expected 4", sb.model.n_windows));
    for (int o = 0; o < 3; o++) onu_ctx_expect(o);
    reg_expect(REG_RANGE_ONU, 1, 32'hFF, "RANGE_ONU");
    flag_expect(FL_RANGE_FAIL, 1'b1, "RANGE_FAIL");
    flag_expect(FL_RANGED, 1'b1, "RANGED");
    for (int t = tb_frame - 4; t <= tb_frame + 1 && granted < 0; t++) if (watch_get(0, t) > 0) granted = t;
    if (granted < 0) fail("ONU 0 at EQD_MAX never granted after ranging");
    if (sb.model.max_abs_err[0] != 0 || sb.model.max_abs_err[2] != 0)
      fail($sformatf("arrival errors after ranging: ONU 0 %0d bits, ONU 2 %0d bits", sb.model.max_abs_err[0],
                     sb.model.max_abs_err[2]));
    monitor_counters_expect();
    brx.print_summary();
  endtask
