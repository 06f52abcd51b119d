  // A second strobe in the cycle of a realigned cutoff cancels that cutoff's window and brings
  // a second realigned cutoff in the next cycle, whose window must stay. A discovery decided at
  // the first cutoff is cleared and not repeated, so the second one decides nothing.
  task automatic test_range_slip_twice();
    realigned_start();
    realigned_pass(0, REALIGNED_FIRST, 1'b1, 5000, 31);
    realigned_pass(1, REALIGNED_RETRY, 1'b1, 27000, 0);
    realigned_pass(2, REALIGNED_DISCOVERY, 1'b1, 12345, 250001);
    realigned_finish();
  endtask
