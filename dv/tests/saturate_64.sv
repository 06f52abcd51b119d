  // 64 saturated ONUs with one allocation each and 128 words of overhead.
  task automatic test_saturate_64();
    localparam int ONUS = 64;
    localparam int ASSURED_WORDS = 1000;
    localparam int WINDOW = 64;
    localparam int LAST = 199;
    int sf;
    int first;
    real utilization;
    real weight_sum = 0.0;
    real surplus_sum = 0.0;
    real worst_assured = 0.0;
    real worst_share = 0.0;

    start_up();
    pop.place_onus(sh_teq);
    for (int o = 0; o < ONUS; o++) begin
      sla_set(o, 0, 64 * ASSURED_WORDS, 100000, 16 + 16 * (o % 4), o);
      pop.saturate(o);
    end
    onus_preset(0, ONUS, 1, 0);
    commit(1'b1, 0, -1, sf);
    note($sformatf("swap in frame %0d", sf));

    first = LAST - WINDOW + 1;
    stats_clear(first, LAST);
    wait_frame(LAST - 1);

    if (stats_frames != WINDOW) fail($sformatf("%0d maps delivered in frames %0d to %0d", stats_frames, first, LAST));
    utilization = real'(stats_payload) / (real'(WINDOW) * 100000.0);
    $display("upstream utilization %0.2f %% over frames %0d to %0d (target 88 %%)", 100.0 * utilization, first, LAST);
    if (utilization < 0.88) fail($sformatf("utilization %0.2f %% below 88 %%", 100.0 * utilization));

    for (int a = 0; a < ONUS; a++) begin
      weight_sum += sh_sla[a].weight;
      surplus_sum += real'(stats_alloc[a]) / WINDOW - ASSURED_WORDS;
    end
    $display("alloc  weight  words/frame  assured error  surplus share  weight share  share error");
    for (int a = 0; a < ONUS; a++) begin
      real rate = real'(stats_alloc[a]) / WINDOW;
      real shortfall = (rate < ASSURED_WORDS) ? ASSURED_WORDS - rate : 0.0;
      real share = (surplus_sum > 0) ? (rate - ASSURED_WORDS) / surplus_sum : 0.0;
      real target = sh_sla[a].weight / weight_sum;
      real share_err = (share - target) / target;
      $display("%5d  %6d  %11.2f  %13.2f  %12.4f  %12.4f  %10.2f %%", a, sh_sla[a].weight, rate,
               shortfall, share, target, 100.0 * share_err);
      if (shortfall > worst_assured) worst_assured = shortfall;
      if ((share_err < 0 ? -share_err : share_err) > worst_share) worst_share = share_err < 0 ? -share_err : share_err;
      if (shortfall > 1.0) fail($sformatf("allocation %0d below its assured rate by %0.2f words per frame", a, shortfall));
      if (share_err > 0.02 || share_err < -0.02)
        fail($sformatf("allocation %0d surplus share off its weight by %0.2f %%", a, 100.0 * share_err));
    end
    $display("worst assured shortfall %0.3f words per frame (target 1), worst share error %0.2f %% (target 2 %%)",
             worst_assured, 100.0 * worst_share);
    brx.print_summary();
  endtask
