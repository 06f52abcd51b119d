  // A short form of strobe_cross for the netlist: eight ONUs on four profiles with
  // leads past guard and preamble, six frames of grants, reports and strobes.
  task automatic test_strobe_short();
    strobe_cross_run(8, 6);
  endtask
