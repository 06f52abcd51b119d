  // The notice port at full load for three frames, with the slots and traffic of notice_load.
  task automatic test_notice_short();
    notice_load_run(3);
  endtask
