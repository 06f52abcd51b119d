  task automatic profile_refusal(profile_t pr[4], string what);
    for (int p = 0; p < 4; p++) profile_write(p, pr[p]);
    commit_model_refusal(RSN_PROFILE, what);
  endtask

  // Profile sets refused with reason 6 where more than one profile breaks a rule, so that
  // REFUSE.INDEX must pick one: an overhead fault and a lead spread fault on different
  // profiles, spreads of each strobe kind with several profiles out of range, faults of
  // two kinds, and two profiles with the same largest lead. ALLOC_ONU and PIN_FRAME, whose
  // rules also share a code, then get each of their two faults on a lower and a higher entry.
  // Each refusal is compared with the model. With the reset profiles M is 128, so a spread of
  // 128 words breaks the rule.
  task automatic test_commit_profile_index();
    profile_t base = sh_prof[0];
    profile_t pr[4];
    sla_t sla_off = '{0, 0, 0, 0, 0, 1'b0};

    start_up();

    // SPREAD AND OVERHEAD ON DIFFERENT PROFILES
    pr = '{base, base, base, base};
    pr[1].reset_lead = 208;
    pr[2] = prof_make(1, 1, 1, 80, 8, 40);
    profile_refusal(pr, "lead spread on profile 1, overhead 3 on profile 2");

    pr = '{base, base, base, base};
    pr[1] = prof_make(1, 1, 1, 80, 8, 40);
    pr[2].reset_lead = 208;
    profile_refusal(pr, "overhead 3 on profile 1, lead spread on profile 2");

    // SEVERAL PROFILES OUT OF RANGE
    pr = '{base, base, base, base};
    pr[0].reset_lead = 200;
    pr[1].reset_lead = 250;
    pr[2].reset_lead = 60;
    profile_refusal(pr, "RESET_LEAD 200, 250, 60, 80");

    pr = '{base, base, base, base};
    pr[0].open_lead = 150;
    pr[1].open_lead = 200;
    pr[3].open_lead = 20;
    profile_refusal(pr, "OPEN_LEAD 150, 200, 8, 20");

    pr = '{base, base, base, base};
    pr[0].close_lag = 180;
    pr[1].close_lag = 220;
    pr[3].close_lag = 50;
    profile_refusal(pr, "CLOSE_LAG 180, 220, 40, 50");

    // TWO KINDS AND A TIE
    pr = '{base, base, base, base};
    pr[1].open_lead = 150;
    pr[3].reset_lead = 250;
    profile_refusal(pr, "OPEN_LEAD 150 on profile 1, RESET_LEAD 250 on profile 3");

    pr = '{base, base, base, base};
    pr[1].reset_lead = 250;
    pr[2].reset_lead = 250;
    profile_refusal(pr, "RESET_LEAD 250 on profiles 1 and 2");

    for (int p = 0; p < 4; p++) profile_write(p, base);

    // ALLOC_ONU
    // ONU 1 has MODE 0 and allocations 8 to 11, ONU 0 allocations 0 to 3.
    onu_write(0, '{0, MODE_PRESET, 0, 0, 4});
    onu_write(1, '{0, MODE_OFF, 0, 8, 4});
    sla_set(9, 0, 64, 10, 1, 1);
    sla_set(12, 0, 64, 10, 1, 0);
    commit_model_refusal(RSN_ALLOC_ONU, "allocation 9 of an ONU in MODE 0, 12 outside its block");
    sla_write(12, sla_off);
    sla_set(9, 0, 64, 10, 1, 0);
    sla_set(10, 0, 64, 10, 1, 1);
    commit_model_refusal(RSN_ALLOC_ONU, "allocation 9 outside its block, 10 of an ONU in MODE 0");
    sla_write(9, sla_off);
    sla_write(10, sla_off);

    // PIN_FRAME
    // Allocation 0 is enabled and allocation 2 is not.
    sla_set(0, 0, 64, 10, 1, 0);
    pin_write(1, 1000, 100, 2);
    pin_write(4, 99900, 100, 0);
    commit_model_refusal(RSN_PIN_FRAME, "slot 1 on a disabled allocation, slot 4 past the frame end");
    pin_write(1, 99900, 100, 0);
    pin_write(4, 1000, 100, 2);
    commit_model_refusal(RSN_PIN_FRAME, "slot 1 past the frame end, slot 4 on a disabled allocation");
    pin_write(1, 0, 0, 0, 1'b0);
    pin_write(4, 0, 0, 0, 1'b0);
    sla_write(0, sla_off);
    onu_write(0, '{0, MODE_OFF, 0, 0, 0});
    onu_write(1, '{0, MODE_OFF, 0, 0, 0});

    // MENDED
    commit_ok();
    wait_frame(tb_frame + 3);
  endtask
