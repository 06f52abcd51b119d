  // ONUs in MODE 1 with no room for a ranging window: QW_ALLOW at its reset value 0, then a
  // two-part window whose grant would straddle the frame end. The check refuses both with
  // reason 11 and the lowest ranging ONU, as the model does. A window of one part passes, and
  // the ranging windows then follow in the maps.
  task automatic commit_model_refusal(int reason_spec, string what);
    int reason;
    int index;
    // the scoreboard mirrors a write into the model only after its response
    wait_cycles(50);
    sb.model.ref_check(reason, index);
    if (reason != reason_spec)
      fail($sformatf("%s: the model gives reason %0d index %0d, the rule reason %0d", what, reason, index,
                     reason_spec));
    note($sformatf("%s: expecting reason %0d index %0d", what, reason, index));
    commit_start();
    commit_finish(1'b0, reason, index);
  endtask

  task automatic test_commit_range_fit();
    int sf;
    int reason;
    int index;

    start_up();
    pop.place_onus(sh_teq);
    onus_preset(0, 2, 1, 0);
    onus_ranging(9, 2, 1, 0, 10);
    onus_ranging(5, 1, 1, 0, 12);
    for (int a = 0; a < 2; a++) sla_set(a, 0, 64 * 100, 1000, 4, a);
    sla_set(10, 0, 64 * 100, 1000, 4, 9);
    sla_set(11, 0, 64 * 100, 1000, 4, 10);
    sla_set(12, 0, 64 * 100, 1000, 4, 5);

    // QW_ALLOW 0
    commit_model_refusal(RSN_RANGE_FIT, "QW_ALLOW 0");

    // EW 100, RESP_TIME 200 and B 136 give L 436 in two parts of up to 220 words, whose grant
    // would cross the frame end, and L - EW is over QW_ALLOW
    window_config(3200, 200, 220, 0, 3);
    commit_model_refusal(RSN_RANGE_FIT, "two-part window with a straddling grant");

    // one more word of RESP_TIME needs a window that cannot fit in two parts at all
    window_config(3200, 300, 260, 0, 3);
    commit_model_refusal(RSN_RANGE_FIT, "window over twice QW_ALLOW");

    // room for one part
    window_config(320000, 12, 12000, 0, 3);
    sb.model.ref_check(reason, index);
    if (reason != 0) fail($sformatf("the model refuses a window of one part, reason %0d index %0d", reason, index));
    commit(1'b1, 0, -1, sf);
    wait_frame(sf + 6);
    counter_expect(CNT_MAP_ABORT, 0, "MAP_ABORT");
  endtask
