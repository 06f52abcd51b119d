  // 64 saturated ONUs with equal weights, allocation 10 capped at 500 words a frame. Its
  // unused surplus must not pass to its neighbour: every other allocation gets the same share.
  task automatic test_surplus_capped();
    localparam int ONUS = 64;
    localparam int CAPPED = 10;
    localparam int MAXR = 500;
    localparam int WINDOW = 32;
    int sf;
    int first;
    real mean = 0.0;
    real worst = 0.0;

    start_up();
    pop.place_onus(sh_teq);
    onus_preset(0, ONUS, 1, 0);
    for (int a = 0; a < ONUS; a++) begin
      sla_set(a, 0, 64 * 200, (a == CAPPED) ? MAXR : 100000, 100, a);
      pop.saturate(a);
    end
    commit(1'b1, 0, -1, sf);
    first = service_frame(sf, ONUS) + 12;
    stats_clear(first, first + WINDOW - 1);
    wait_frame(first + WINDOW - 1);

    for (int a = 0; a < ONUS; a++) if (a != CAPPED) mean += real'(stats_alloc[a]) / WINDOW;
    mean = mean / (ONUS - 1);
    $display("capped allocation %0d: %0.1f words a frame (MAXR %0d); others %0.1f on average", CAPPED,
             real'(stats_alloc[CAPPED]) / WINDOW, MAXR, mean);
    if (stats_alloc[CAPPED] > MAXR * WINDOW) fail($sformatf("capped allocation got %0d words in %0d frames", stats_alloc[CAPPED], WINDOW));
    for (int a = 0; a < ONUS; a++) begin
      real rate = real'(stats_alloc[a]) / WINDOW;
      real error = (rate - mean) / mean;
      if (a == CAPPED) continue;
      if ((error < 0 ? -error : error) > worst) worst = error < 0 ? -error : error;
      if (error > 0.02 || error < -0.02)
        fail($sformatf("allocation %0d: %0.1f words a frame, %0.2f %% off the equal share", a, rate, 100.0 * error));
    end
    $display("largest deviation from the equal share %0.2f %% (allocation %0d gets %0.1f)", 100.0 * worst,
             CAPPED + 1, real'(stats_alloc[CAPPED+1]) / WINDOW);
    $display("payload %0.2f %%", 100.0 * real'(stats_payload) / (WINDOW * 100000.0));
  endtask
