  // Discovery, ranging and drift corrections of twelve ONUs, three of them drifting.
  task automatic test_range_short();
    range_drift_run(12, 3, 40);
  endtask
