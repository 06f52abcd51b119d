  // 1,024 saturated allocations with weights 249 and 250 and 32 words of overhead: the share
  // keeps payload at 88 % or more and every allocation within 2 % of its weight.
  task automatic test_share_1024();
    localparam int WINDOW = 64;
    int sf;
    int first;
    real weight_sum = 0.0;
    real worst = 0.0;
    real utilization;

    start_up();
    for (int p = 0; p < 4; p++) profile_write(p, prof_make(8, 16, 8, 60, 8, 20));
    global_write(REG_POLL, {16'd8, 8'd255, 8'd8});
    pop.place_onus(sh_teq);
    onus_preset(0, 256, 4, 0);
    for (int a = 0; a < 1024; a++) begin
      sla_set(a, 0, 0, 100000, (a % 2) ? 250 : 249, a / 4);
      pop.saturate(a);
      weight_sum += (a % 2) ? 250 : 249;
    end
    commit(1'b1, 0, -1, sf);
    first = service_frame(sf, 256) + 8;
    stats_clear(first, first + WINDOW - 1);
    wait_frame(first + WINDOW - 1);

    if (stats_frames != WINDOW) fail($sformatf("%0d maps delivered of %0d", stats_frames, WINDOW));
    utilization = real'(stats_payload) / (WINDOW * 100000.0);
    $display("payload %0.2f %% over %0d frames (target 88 %%)", 100.0 * utilization, WINDOW);
    if (utilization < 0.88) fail($sformatf("payload %0.2f %% below 88 %%", 100.0 * utilization));
    for (int a = 0; a < 1024; a++) begin
      real target = ((a % 2) ? 250.0 : 249.0) / weight_sum * real'(stats_payload);
      real error = (real'(stats_alloc[a]) - target) / target;
      if ((error < 0 ? -error : error) > worst) worst = error < 0 ? -error : error;
      if (error > 0.02 || error < -0.02)
        fail($sformatf("allocation %0d: %0d words against %0.0f for its weight (%0.2f %%)", a, stats_alloc[a], target,
                       100.0 * error));
    end
    $display("largest share error %0.2f %% (target 2 %%)", 100.0 * worst);
  endtask
