  // Tables with several faults of one rule, where REFUSE.INDEX must name exactly one entry.
  // ALLOC_RANGE names the lowest ONU that breaks the limits or whose block overlaps another
  // one, and PIN_OVERLAP the first burst in OFFSET order that overlaps one before it. Each
  // refusal is compared with the model.
  task automatic test_commit_index();
    onu_t off = '{0, MODE_OFF, 0, 0, 0};

    start_up();
    pop.place_onus(sh_teq);

    // two overlapping pairs, the lower pair not holding the lowest ONU
    onu_write(9, '{pop.eqd_req[9], MODE_PRESET, 0, 0, 8});
    onu_write(3, '{pop.eqd_req[3], MODE_PRESET, 0, 4, 2});
    onu_write(7, '{pop.eqd_req[7], MODE_PRESET, 0, 20, 4});
    onu_write(2, '{pop.eqd_req[2], MODE_PRESET, 0, 22, 1});
    commit_model_refusal(RSN_ALLOC_RANGE, "two overlapping pairs");
    onu_write(9, off);
    onu_write(3, off);
    onu_write(7, off);
    onu_write(2, off);

    // equal FIRST, a block inside another, and one apart
    onu_write(12, '{pop.eqd_req[12], MODE_RANGE, 0, 100, 10});
    onu_write(8, '{pop.eqd_req[8], MODE_PRESET, 0, 100, 3});
    onu_write(5, '{pop.eqd_req[5], MODE_PRESET, 0, 103, 2});
    onu_write(1, '{pop.eqd_req[1], MODE_PRESET, 0, 200, 16});
    commit_model_refusal(RSN_ALLOC_RANGE, "nested blocks and equal FIRST");
    onu_write(12, off);
    onu_write(8, off);
    onu_write(5, off);
    onu_write(1, off);

    // a block past the end takes no part in the overlap test
    onu_write(6, '{pop.eqd_req[6], MODE_PRESET, 0, 1020, 8});
    onu_write(4, '{pop.eqd_req[4], MODE_PRESET, 0, 1022, 2});
    commit_model_refusal(RSN_ALLOC_RANGE, "block past the end");
    onu_write(6, off);
    onu_write(4, off);

    // pinned bursts: two inside a long one, and two at one OFFSET
    onu_write(0, '{pop.eqd_req[0], MODE_PRESET, 0, 0, 8});
    for (int a = 0; a < 8; a++) sla_set(a, 0, 64 * 100, 1000, 4, 0);
    pin_write(5, 1000, 5000, 1);
    pin_write(2, 2000, 100, 2);
    pin_write(9, 3000, 100, 3);
    pin_write(1, 50000, 100, 4);
    pin_write(0, 50000, 200, 5);
    commit_model_refusal(RSN_PIN_OVERLAP, "bursts inside a long one and at one OFFSET");
    pin_write(5, 1000, 500, 1);
    commit_model_refusal(RSN_PIN_OVERLAP, "two bursts at one OFFSET");

    // no overlap left
    pin_write(0, 60000, 200, 5);
    commit_ok();
    wait_frame(tb_frame + 3);
  endtask
