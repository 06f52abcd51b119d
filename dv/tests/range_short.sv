  // Discovery, ranging and drift corrections of twelve ONUs, three of them drifting. The
  // drifters move at 4, -5 and 6 bits a frame with a fixed grant of 8 words, so that each
  // closes a block of 16 samples beyond 16 bits within the 40 frames.
  task automatic test_range_short();
    range_drift_run(12, 3, 40, 4000, 1000, 8);
  endtask
