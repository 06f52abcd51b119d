  // Granted and received counters preloaded close to 48 bits run into saturation, hold there
  // through more traffic, and a clear of one allocation starts it again from 0. The events are
  // those of stat_counts, and each read must be the model's saturating sum of a run of them.
  localparam int SS_ALLOCS = 4;
  localparam longint unsigned SS_HEADROOM = 10000;
  longint unsigned ss_base[2][ST_ALLOCS];

  function automatic bit ss_allowed(int c, int a, longint unsigned value, longint c0, longint c1);
    int last_min = st_count_before(c, a, c0 - ST_LAG, 1'b0);
    int last_max = st_count_before(c, a, c1, 1'b1);
    for (int i = st_first_min[c][a]; i <= st_first_max[c][a]; i++) begin
      longint unsigned sum = (i == 0) ? ss_base[c][a] : 0;
      for (int j = i; j <= last_max; j++) begin
        if (j > i) sum = pk_ref_pkg::ref_stat_add(sum, st_words[c][a][j-1]);
        if (j >= last_min && sum == value) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Every watched counter against the model, and against the value the step must show.
  task automatic ss_check(string when, bit saturated);
    string counter_name[2] = '{"granted", "received"};
    for (int a = 0; a < SS_ALLOCS; a++)
      for (int c = 0; c < 2; c++) begin
        longint value;
        longint c0;
        longint c1;
        bit top;
        stat_read(c, a, value, c0, c1);
        top = longint'(value) == pk_ref_pkg::REF_STAT_MAX;
        if (!ss_allowed(c, a, value, c0, c1))
          fail($sformatf("%s: allocation %0d %s words read 0x%012h, not a sum the model allows", when, a,
                         counter_name[c], value));
        else if (top != saturated)
          fail($sformatf("%s: allocation %0d %s words read 0x%012h, expected %s", when, a, counter_name[c], value,
                         saturated ? "saturated" : "below saturation"));
      end
  endtask

  task automatic test_stat_saturate();
    int ready;

    phy_take();
    start_up();
    reg_write(REG_MISS_LIMIT, 0);
    st_silent = -1;
    for (int c = 0; c < 2; c++)
      for (int a = 0; a < ST_ALLOCS; a++) begin
        st_first_min[c][a] = 0;
        st_first_max[c][a] = 0;
        ss_base[c][a] = (a < SS_ALLOCS) ? pk_ref_pkg::REF_STAT_MAX - SS_HEADROOM : 0;
      end
    for (int a = 0; a < SS_ALLOCS; a++) stat_cell_write(a, ss_base[0][a], ss_base[1][a]);
    st_on = 1'b1;
    fork
      st_watch_maps();
      st_drive_meas();
    join_none

    // the preload before the first grant, then saturated within a few frames of traffic
    population(SS_ALLOCS / 2, 2, 3000, 16, 1'b1, ready);
    ss_check("preloaded", 1'b0);
    wait_frame(ready + 6);
    ss_check("past the headroom", 1'b1);
    wait_frame(tb_frame + 4);
    ss_check("four frames on", 1'b1);

    // a clear of one allocation while its bursts come in
    wait_frame_cycle(tb_frame + 1, 30000);
    stat_clear_one(0);
    for (int c = 0; c < 2; c++) ss_base[c][0] = 0;
    wait_frame(tb_frame + 2);
    for (int c = 0; c < 2; c++) begin
      longint value;
      longint c0;
      longint c1;
      stat_read(c, 0, value, c0, c1);
      if (!ss_allowed(c, 0, value, c0, c1) || value == 0 || value > 4 * 64 * 3000)
        fail($sformatf("after the clear: allocation 0 counter %0d reads %0d, not a count from 0", c, value));
      else note($sformatf("after the clear: allocation 0 counter %0d reads %0d", c, value));
    end
    for (int a = 1; a < SS_ALLOCS; a++)
      for (int c = 0; c < 2; c++) begin
        longint value;
        longint c0;
        longint c1;
        stat_read(c, a, value, c0, c1);
        if (longint'(value) != pk_ref_pkg::REF_STAT_MAX)
          fail($sformatf("allocation %0d counter %0d left saturation after the clear of allocation 0", a, c));
      end
  endtask
