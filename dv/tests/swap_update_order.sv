  // Swaps that replace queued EqD updates at chosen places of the update queue, which must
  // keep their place, or withdraw them by a change to MODE 0 or 1. The ONUs have
  // no allocations, so the maps hold only updates and the windows of the ONU being ranged.

  localparam int ORDER_RING = 16;

  typedef struct {
    int onu;
    int eqd;
  } order_entry_t;

  typedef struct {
    int swap;
    int onu;
    int eqd;
    bit withdraw;
  } order_change_t;

  bit order_on = 1'b0;
  int order_through;  // last map checked
  order_entry_t order_queue[$];  // queue after map order_through, as the rule gives it
  order_change_t order_changes[$];  // new updates of each commit, by swap frame
  onu_t order_active[256];
  int order_fill_next;
  int order_pass;
  int order_maps;
  int order_records;
  int order_replaced;  // replacements written for an ONU with an update queued at the swap
  int order_replaced_kept;  // changes that met a queued update of their ONU
  int order_withdrawn;  // changes to MODE 0 or 1 written for an ONU with an update queued
  int order_withdrawn_kept;  // withdrawals that met a queued update of their ONU
  int order_withdrawn_value[int];  // PRESET of each withdrawn update, by ONU
  int order_ranging[$];  // ONUs moved to MODE 1 whose ranging result is still due
  int order_ranged;
  int order_model_frame[ORDER_RING];
  int order_model_count[ORDER_RING];
  order_entry_t order_model_updates[ORDER_RING][8];
  bit order_model_ranging[ORDER_RING][8];

  // MODEL PLANS
  function automatic void order_capture();
    foreach (sb.model.maps[i]) begin
      pk_ref_pkg::ref_map m = sb.model.maps[i];
      int slot = m.frame % ORDER_RING;
      if (order_model_frame[slot] == int'(m.frame)) continue;
      order_model_frame[slot] = m.frame;
      order_model_count[slot] = m.updates.size();
      foreach (m.updates[k])
        if (k < 8) begin
          order_model_updates[slot][k] = '{m.updates[k].onu, m.updates[k].eqd};
          order_model_ranging[slot][k] = m.updates[k].ranging;
        end
    end
  endfunction

  // RULE
  function automatic void order_apply(ref order_entry_t queue[$], input int swap, input bit count);
    foreach (order_changes[i]) begin
      int at = -1;
      if (order_changes[i].swap != swap) continue;
      foreach (queue[k]) if (queue[k].onu == order_changes[i].onu) at = k;
      if (order_changes[i].withdraw) begin
        if (at >= 0) begin
          queue.delete(at);
          if (count) order_withdrawn_kept++;
        end
      end else if (at < 0) begin
        queue.push_back('{order_changes[i].onu, order_changes[i].eqd});
      end else begin
        queue[at].eqd = order_changes[i].eqd;
        if (count) order_replaced_kept++;
      end
    end
  endfunction

  // The model decides when a ranging result is queued, and the result must carry the
  // required EqD of the ONU. It goes ahead of the updates that are not ranging results.
  function automatic void order_ranging_result(int o, ref order_entry_t want[$]);
    foreach (order_ranging[i])
      if (order_ranging[i] == o) begin
        foreach (order_queue[k])
          if (order_queue[k].onu == o) begin
            order_queue.delete(k);
            break;
          end
        want.push_back('{o, pop.eqd_req[o]});
        order_ranging.delete(i);
        order_ranged++;
        return;
      end
  endfunction

  // Queue at the given swap, after the maps planned before it have taken their updates.
  function automatic void order_project(int swap, output order_entry_t queue[$]);
    queue = order_queue;
    for (int t = order_through + 1; t <= swap + 1; t++) begin
      order_apply(queue, t - 2, 1'b0);
      for (int k = 0; k < 8 && queue.size() != 0; k++) void'(queue.pop_front());
    end
  endfunction

  function automatic string order_text(order_entry_t list[$], int most = 8);
    string text = "";
    foreach (list[k]) if (k < most) text = {text, $sformatf(" %0d:%0d", list[k].onu, list[k].eqd)};
    return list.size() == 0 ? " none" : text;
  endfunction

  function automatic bit order_equal(order_entry_t a[$], order_entry_t b[$]);
    if (a.size() != b.size()) return 1'b0;
    foreach (a[k]) if (a[k].onu != b[k].onu || a[k].eqd != b[k].eqd) return 1'b0;
    return 1'b1;
  endfunction

  // MAP CHECK
  function automatic void order_check(int t);
    int slot = t % sink.RING;
    int model_slot = t % ORDER_RING;
    order_entry_t want[$];
    order_entry_t model[$];
    order_entry_t seen[$];

    order_apply(order_queue, t - 2, 1'b1);
    if (order_model_frame[model_slot] == t)
      for (int k = 0; k < order_model_count[model_slot] && k < 8 && order_model_ranging[model_slot][k]; k++)
        order_ranging_result(order_model_updates[model_slot][k].onu, want);
    while (want.size() < 8 && order_queue.size() != 0) want.push_back(order_queue.pop_front());

    if (sink.map_frame[slot] != t) begin
      fail($sformatf("map %0d not in the sink", t));
      return;
    end
    if (sink.map_aborted[slot]) fail($sformatf("map %0d aborted", t));
    for (int k = 0; k < sink.map_neqd[slot]; k++) seen.push_back('{sink.eqd_onu[slot][k], sink.eqd_value[slot][k]});
    foreach (seen[k])
      if (order_withdrawn_value.exists(seen[k].onu) && order_withdrawn_value[seen[k].onu] == seen[k].eqd)
        fail($sformatf("map %0d sends the withdrawn PRESET %0d of ONU %0d", t, seen[k].eqd, seen[k].onu));

    if (order_model_frame[model_slot] != t) fail($sformatf("no model plan for map %0d", t));
    else begin
      for (int k = 0; k < order_model_count[model_slot]; k++) model.push_back(order_model_updates[model_slot][k]);
      if (!order_equal(model, want))
        fail($sformatf("map %0d: the model gives the EqD records%s, the queue rule%s", t, order_text(model),
                       order_text(want)));
    end

    if (!order_equal(seen, want))
      fail($sformatf("map %0d carries the EqD records%s, expected%s", t, order_text(seen), order_text(want)));
    order_maps++;
    order_records += seen.size();
  endfunction

  always @(posedge clk)
    if (order_on) begin
      order_capture();
      while (order_through < sink.last_frame) begin
        order_through++;
        order_check(order_through);
      end
    end

  // TABLE CHANGES
  function automatic int order_onu_at(int position);
    order_entry_t queue[$];
    order_project(next_superframe(), queue);
    if (position < queue.size()) return queue[position].onu;
    fail($sformatf("only %0d updates queued at swap %0d, none at place %0d", queue.size(), next_superframe(),
                   position));
    return -1;
  endfunction

  task automatic order_preset(int o, int value);
    onu_t e = sh_onu[o];
    e.mode = MODE_PRESET;
    e.preset = value;
    onu_write(o, e);
  endtask

  // New PRESET for the ONU at the given place of the queue at the next swap.
  task automatic order_replace(int position);
    int o = order_onu_at(position);
    if (o < 0) return;
    order_preset(o, 500000 + 10000 * order_pass + o);
    order_replaced++;
    note($sformatf("ONU %0d at place %0d of the queue, PRESET %0d to %0d", o, position, order_active[o].preset,
                   sh_onu[o].preset));
  endtask

  // A new PROFILE with the same PRESET leaves the queued update alone.
  task automatic order_same(int position);
    int o = order_onu_at(position);
    onu_t e;
    if (o < 0) return;
    e = sh_onu[o];
    e.prof = 1;
    onu_write(o, e);
    note($sformatf("ONU %0d at place %0d of the queue, PRESET %0d kept, PROFILE 1", o, position, e.preset));
  endtask

  // The ONU at the given place of the queue at the next swap leaves preset mode for MODE 0
  // or 1, which withdraws its queued update. An ONU for ranging gets a required EqD of its own.
  task automatic order_withdraw(int position, int mode);
    int o = order_onu_at(position);
    onu_t e;
    if (o < 0) return;
    e = sh_onu[o];
    e.mode = mode;
    if (mode == MODE_RANGE) onu_delay(o, 250000 + o);
    onu_write(o, e);
    order_withdrawn++;
    order_withdrawn_value[o] = order_active[o].preset;
    note($sformatf("ONU %0d at place %0d of the queue, PRESET %0d withdrawn, MODE %0d", o, position,
                   order_active[o].preset, mode));
  endtask

  // New updates for the next ONUs in turn, which must have none queued.
  task automatic order_fill(int count);
    order_entry_t queue[$];
    order_project(next_superframe(), queue);
    for (int i = 0; i < count; i++) begin
      int o = order_fill_next;
      order_fill_next = (o + 1) % 256;
      foreach (queue[k]) if (queue[k].onu == o) fail($sformatf("fill ONU %0d already queued", o));
      order_preset(o, 10000 * order_pass + o);
    end
  endtask

  task automatic order_swap(string what);
    int sf;
    order_entry_t queue[$];
    commit_start();
    sf = commit_sf;
    order_project(sf, queue);
    note($sformatf("swap %0d, %s, queue head%s", sf, what, order_text(queue, 7)));
    for (int o = 0; o < 256; o++)
      if (sh_onu[o].mode == MODE_PRESET &&
          (order_active[o].mode != MODE_PRESET || order_active[o].preset != sh_onu[o].preset))
        order_changes.push_back('{sf, o, sh_onu[o].preset, 1'b0});
      else if (sh_onu[o].mode != order_active[o].mode && sh_onu[o].mode inside {MODE_OFF, MODE_RANGE})
        order_changes.push_back('{sf, o, 0, 1'b1});
    for (int o = 0; o < 256; o++)
      if (sh_onu[o].mode == MODE_RANGE && order_active[o].mode != MODE_RANGE) order_ranging.push_back(o);
    order_active = sh_onu;
    order_pass++;
    commit_finish();
  endtask

  task automatic test_swap_update_order();
    int first;
    int last;

    start_up();
    pop.reports_on = 1'b0;
    for (int o = 0; o < 256; o++) begin
      pop.eqd_check[o] = 1'b0;
      order_active[o] = sh_onu[o];
    end
    for (int i = 0; i < ORDER_RING; i++) order_model_frame[i] = -1;
    order_queue.delete();
    order_changes.delete();
    order_pass = 0;
    order_maps = 0;
    order_records = 0;
    order_replaced = 0;
    order_replaced_kept = 0;
    order_withdrawn = 0;
    order_withdrawn_kept = 0;
    order_withdrawn_value.delete();
    order_ranging.delete();
    order_ranged = 0;
    wait_frame(2);
    order_through = sink.last_frame;
    first = order_through + 1;
    order_on = 1'b1;

    // ONUS 0 TO 79 IN PRESET MODE
    for (int o = 0; o < 80; o++) order_preset(o, 100 + o);
    order_fill_next = 80;
    order_swap("ONUs 0 to 79 in preset mode");

    // ONUS 64, 70 AND 72 AT PLACES 0, 6 AND 8
    if (order_onu_at(0) != 64) fail($sformatf("ONU %0d at the head of the queue, expected 64", order_onu_at(0)));
    order_preset(64, 7064);
    order_preset(70, 7070);
    order_preset(72, 7072);
    order_replaced += 3;
    order_swap("ONUs 64, 70 and 72 replaced at places 0, 6 and 8");

    // ONE PLACE A SWAP
    order_fill(112);
    order_swap("112 new updates");
    for (int position = 1; position <= 6; position++) begin
      order_replace(position);
      order_fill(64);
      order_swap($sformatf("place %0d replaced", position));
    end

    // PLACES 0 TO 6 AND DEEP
    for (int position = 0; position <= 6; position++) order_replace(position);
    order_replace(40);
    order_fill(64);
    order_swap("places 0 to 6 and 40 replaced");

    // SAME PRESET AT THE HEAD
    order_same(0);
    order_replace(1);
    order_replace(3);
    order_replace(40);
    order_swap("same PRESET at place 0, places 1, 3 and 40 replaced");

    // WITHDRAWN BY MODE 0 AND 1
    order_fill(112);
    order_swap("112 new updates");
    window_config(32 * sh_teq, 40, 12000, 0, 3);
    order_withdraw(1, MODE_OFF);
    order_withdraw(5, MODE_RANGE);
    order_withdraw(30, MODE_OFF);
    order_replace(12);
    order_swap("places 1 and 30 to MODE 0, place 5 to MODE 1, place 12 replaced");

    // DRAIN
    last = commit_sf + 2;
    while ((order_through < last || order_queue.size() != 0 || order_ranging.size() != 0) && tb_frame < last + 12)
      @(posedge clk);
    wait_frame(tb_frame + 2);
    order_on = 1'b0;
    if (order_queue.size() != 0) fail($sformatf("%0d updates still queued by frame %0d", order_queue.size(), tb_frame));
    note($sformatf("%0d maps from %0d to %0d checked, %0d EqD records, %0d replacements of a queued update",
                   order_maps, first, order_through, order_records, order_replaced_kept));
    if (order_replaced_kept != order_replaced)
      fail($sformatf("%0d replacements met a queued update at their swap, %0d written", order_replaced_kept,
                     order_replaced));

    // WITHDRAWN ONUS
    note($sformatf("%0d withdrawals of a queued update, %0d ranging results", order_withdrawn_kept, order_ranged));
    if (order_withdrawn_kept != order_withdrawn)
      fail($sformatf("%0d withdrawals met a queued update at their swap, %0d written", order_withdrawn_kept,
                     order_withdrawn));
    foreach (order_ranging[i])
      fail($sformatf("no ranging result for ONU %0d by frame %0d", order_ranging[i], tb_frame));
    foreach (order_withdrawn_value[o]) begin
      if (sh_onu[o].mode == MODE_RANGE && sb.model.onu_state[o] != OST_SERVICE)
        fail($sformatf("ONU %0d in model state %0d after its ranging, expected in service", o,
                       sb.model.onu_state[o]));
      onu_ctx_expect(o);
    end
  endtask
