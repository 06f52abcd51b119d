  // Arrival monitor corner cases with four preset ONUs: an arrival that leaves the drift
  // window while bursts are already planned, a run of missing bursts, a delimiter outside
  // every lock window and rogue energy in a silent stretch.
  task automatic test_drift_window();
    localparam int ONUS = 4;
    localparam int JUMPER = 1;
    localparam int SILENT = 2;
    int ready;
    int sf;
    int jump_frame;
    int quiet_frame;
    onu_t moved;

    start_up();
    reg_write(REG_MISS_LIMIT, 3);
    monitor_population(ONUS, ready);
    wait_frame(ready + 2);
    if (sb.model.n_suspend != 0 || sb.model.n_unmatched != 0)
      fail("suspension or unmatched delimiter before any fault");

    // the ONU arrives 600 bits late from the next map on; its planned bursts keep their strobes
    wait_frame_cycle(tb_frame + 1, 30000);
    jump_frame = tb_frame;
    pop.drift_bits[JUMPER] = 600;
    pop.eqd_check[JUMPER] = 1'b0;
    wait_onu_state(JUMPER, OST_SUSPENDED, 6, "suspended for its arrival");
    reg_expect_soon(REG_MON_ONU, (1 << 8) | JUMPER, 32'h3FF, "MON_ONU after the late arrival");
    flag_expect(FL_SUSPEND, 1'b1, "SUSPEND");
    note($sformatf("ONU %0d suspended in frame %0d after a jump in frame %0d, worst error %0d bits", JUMPER,
                   tb_frame, jump_frame, sb.model.max_abs_err[JUMPER]));

    // a silent ONU goes missing three times in a row
    pop.silent[SILENT] = 1'b1;
    wait_onu_state(SILENT, OST_SUSPENDED, 8, "suspended for missing bursts");
    reg_expect_soon(REG_MON_ONU, (2 << 8) | SILENT, 32'h3FF, "MON_ONU after the missing bursts");
    flag_expect(FL_MISS_BURST, 1'b1, "MISS_BURST");

    // a delimiter and energy where no burst is planned
    quiet_frame = tb_frame + 2;
    brx.add_meas(32 * word_index(quiet_frame, 90000) + 7);
    brx.add_rogue(quiet_frame, 95000, 10);
    wait_frame_cycle(quiet_frame + 1, 1000);
    reg_count_expect(REG_CNT_ROGUE_FRAME, (ROGUE_EN && sb.model.rogue_frame_count.exists(quiet_frame)) ?
                     sb.model.rogue_frame_count[quiet_frame] : 0, "ROGUE_FRAME");
    flag_expect(FL_UNMATCHED, 1'b1, "UNMATCHED");
    flag_expect(FL_ROGUE, ROGUE_EN != 0, "ROGUE");
    if (!sb.model.rogue_frame_count.exists(quiet_frame) || sb.model.rogue_frame_count[quiet_frame] != 10)
      fail($sformatf("model counts %0d rogue words in frame %0d, 10 injected",
                     sb.model.rogue_frame_count.exists(quiet_frame) ? sb.model.rogue_frame_count[quiet_frame] : 0,
                     quiet_frame));

    // a new preset brings the late ONU back, on time
    moved = sh_onu[JUMPER];
    moved.preset = pop.eqd_req[JUMPER] - 600;
    onu_write(JUMPER, moved);
    commit(1'b1, 0, -1, sf);
    wait_onu_state(JUMPER, OST_SERVICE, 12, "back in service");
    wait_frame(tb_frame + 6);
    if (sb.model.last_err[JUMPER] != 0)
      fail($sformatf("ONU %0d arrives %0d bits off after its new preset", JUMPER, sb.model.last_err[JUMPER]));
    onu_ctx_expect(JUMPER);
    onu_ctx_expect(SILENT);
    monitor_counters_expect();
    brx.print_summary();
  endtask
