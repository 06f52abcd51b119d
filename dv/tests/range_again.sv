  // An ONU that holds an old EqD is ranged again and gets the same EqD: first after a
  // suspension for missing bursts, then after a reset of the clk domain alone.
  task automatic test_range_again();
    localparam int TARGET = 0;
    int unsigned first_eqd;
    int first_swap;

    start_up();
    window_config(320000, 12, 12000, 0, 3);
    reg_write(REG_MISS_LIMIT, 2);
    onu_delay(TARGET, 123457);
    onu_delay(1, 200000);
    pop.meas_on = 1'b1;
    onus_ranging(0, 2, 1, 0);
    for (int o = 0; o < 2; o++) begin
      sla_set(o, 64 * 50, 64 * 300, 20000, 8, o);
      pop.load[o] = 64 * 200;
    end
    commit_ok();
    wait_onu_state(TARGET, OST_SERVICE, 16, "in service");
    wait_onu_state(1, OST_SERVICE, 16, "in service");
    first_eqd = sb.model.onu_eqd[TARGET];
    note($sformatf("ONU %0d ranged with EqD %0d bits", TARGET, first_eqd));
    if (first_eqd != 123457) fail($sformatf("first ranging gave %0d bits, expected 123457", first_eqd));
    wait_frame(tb_frame + 3);

    // silent until suspended for missing bursts, then ranged again while holding its EqD; the
    // fixed rate keeps a burst in every frame although a silent ONU sends no report
    pop.silent[TARGET] = 1'b1;
    wait_onu_state(TARGET, OST_SUSPENDED, 10, "suspended");
    pop.silent[TARGET] = 1'b0;
    reg_expect_soon(REG_MON_ONU, (2 << 8) | TARGET, 32'h3FF, "MON_ONU after the missing bursts");
    wait_onu_state(TARGET, OST_SERVICE, 16, "in service again");
    note($sformatf("ONU %0d ranged again with EqD %0d bits, holding %0d", TARGET, sb.model.onu_eqd[TARGET],
                   pop.eqd_at(TARGET, tb_frame)));
    if (sb.model.onu_eqd[TARGET] != first_eqd)
      fail($sformatf("second ranging gave %0d bits, first %0d", sb.model.onu_eqd[TARGET], first_eqd));
    onu_ctx_expect(TARGET);
    wait_frame(tb_frame + 3);
    monitor_counters_expect();

    // rst alone, the ONUs keep the EqD they hold
    rst <= 1'b1;
    @(posedge clk);
    sink.clear();
    brx.clear();
    pop.keep_eqd = 1'b1;
    pop.clear();
    rpt.clear();
    tb_running = 1'b0;
    tb_frame = 0;
    repeat (300) @(posedge clk);
    rst <= 1'b0;
    mirror_reset();
    wait_ready();
    timebase_start();
    window_config(320000, 12, 12000, 0, 3);
    onus_ranging(0, 2, 1, 0);
    for (int o = 0; o < 2; o++) begin
      sla_set(o, 64 * 50, 64 * 300, 20000, 8, o);
      pop.load[o] = 64 * 200;
    end
    commit(1'b1, 0, -1, first_swap);
    wait_onu_state(TARGET, OST_SERVICE, 16, "in service after rst");
    note($sformatf("after rst ONU %0d ranged with EqD %0d bits, holding %0d", TARGET, sb.model.onu_eqd[TARGET],
                   pop.eqd_at(TARGET, tb_frame)));
    if (sb.model.onu_eqd[TARGET] != first_eqd)
      fail($sformatf("ranging after rst gave %0d bits, first %0d", sb.model.onu_eqd[TARGET], first_eqd));
    onu_ctx_expect(TARGET);
    wait_frame(tb_frame + 3);
    monitor_counters_expect();
    brx.print_summary();
  endtask
