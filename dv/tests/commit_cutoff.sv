  // Commits that move CUTOFF from 50,000 to 0, from 0 to 1 and from 1 back to 50,000, each
  // with a new pinned order, while notices arrive at full load and reports flow. Every record
  // of every map is compared with the model, so a unit that read a different table than the
  // others in a swap frame shows up as a mismatch.
  task automatic cutoff_commit(int cutoff, int rank0, int moved);
    int sf;
    int offset = pin_offset[rank0];
    pin_write(rank0, pin_offset[moved], pin_size[rank0], pin_alloc[rank0]);
    pin_write(moved, offset, pin_size[moved], pin_alloc[moved]);
    global_write(REG_CUTOFF, cutoff);
    commit(1'b1, 0, -1, sf);
    pins_swapped();
    note($sformatf("CUTOFF %0d from frame %0d, slot %0d at OFFSET %0d", cutoff, sf, moved, offset));
    wait_frame(sf + 3);
  endtask

  task automatic test_commit_cutoff();
    int ready;

    start_up();
    notice_population(ready);
    wait_frame(ready);

    ntc_gen_last = 1 << 30;
    ntc.full_load = 1'b1;

    // slot 0 leads the OFFSET order, then slot 2, 4 and 1
    cutoff_commit(0, 0, 2);
    cutoff_commit(1, 2, 4);
    cutoff_commit(50000, 4, 1);

    if (NOTICE_EN) notice_counters_check();
    else ntc.full_load = 1'b0;
    wait_frame(tb_frame + 3);
    counter_expect(CNT_MAP_ABORT, 0, "MAP_ABORT");
    counter_expect(CNT_DEADLINE_MISS, 0, "DEADLINE_MISS");
  endtask

  // The scan of pk_range over the ONUs that a swap changed must end within the swap hold. The
  // cutoff also waits for it, which the model does not follow, so a longer scan fails here.
`ifndef PK_GATE
  always @(posedge clk)
    if (!rst && dut.u_tbase.range_busy_reg && !dut.u_tbase.hold_on_reg)
      fail("the scan of a swap outlasted the swap hold");

  always @(posedge clk)
    if (!rst && dut.tb_cutoff && dut.u_range.hold_reg != '0)
      fail("cutoff while a swap is not yet applied to the update queues");
`endif
