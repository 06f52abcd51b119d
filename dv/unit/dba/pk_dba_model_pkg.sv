// Transaction-level model of one DBA run, kept apart from the RTL structure.
package pk_dba_model_pkg;

  typedef struct {
    int onu;
    int alloc;
    int words;
    int prof;
    bit first;
    bit last;
  } beat_t;

  class dba_model;
    // tables and configuration
    bit     [127:0] sla          [1024];
    bit     [ 63:0] onu_tbl      [ 256];
    bit     [255:0] grant_en;
    int             ovh_prof     [   4];
    int             ovh_max;
    int             poll_period;
    int             poll_limit;
    int             poll_words;
    int             stale_frames;

    // state
    bit     [127:0] ctx          [1024];
    longint         fc           [1024];
    longint         ac           [1024];
    longint         dc           [1024];
    longint         share_prev;
    int             rot;

    // results of the last run
    beat_t          beats        [   $];
    int             stale_count;
    bit             cut_any;
    longint         share;
    int             payload;
    int             records;

    int             trace_alloc          = -1;
    int             pin_words    [int];  // pinned grant of the frame by allocation

    // run locals
    longint         cap;
    int             recs;
    int             polls;
    bit             opened       [ 256];
    longint         tot          [1024];
    int             cut_pos;

    function new();
      foreach (ctx[i]) begin
        ctx[i] = '0;
        fc[i]  = 0;
        ac[i]  = 0;
        dc[i]  = 0;
      end
      share_prev = 0;
      rot = 0;
    endfunction

    function automatic longint min2(longint a, longint b);
      return (a < b) ? a : b;
    endfunction

    function automatic longint max2(longint a, longint b);
      return (a > b) ? a : b;
    endfunction

    function automatic void note_cut(int o);
      int pos;
      pos = (o - rot + 256) % 256;
      if (pos < cut_pos) cut_pos = pos;
    endfunction

    function automatic longint take(int o, int a, longint want);
      longint ovh_need;
      int     rec_need;
      longint g;
      ovh_need = opened[o] ? 0 : ovh_prof[onu_tbl[o][37:36]];
      rec_need = (tot[a] == 0) ? 1 : 0;
      if (want == 0) return 0;
      if (recs < rec_need) begin
        note_cut(o);
        return 0;
      end
      if (cap >= want + ovh_need) begin
        g = want;
      end else if (cap > ovh_need) begin
        g = cap - ovh_need;
        note_cut(o);
      end else begin
        note_cut(o);
        return 0;
      end
      if (a == trace_alloc)
        $display("model: take want %0d grant %0d cap %0d opened %0d", want, g, cap, opened[o]);
      cap = cap - g - ovh_need;
      recs = recs - rec_need;
      opened[o] = 1;
      return g;
    endfunction

    function automatic void run(longint frame_n, int free_words, int obstacles, int pinned);
      int     list_onu  [$];
      int     list_alloc[$];
      int     list_end  [$];
      longint t16;
      int     t_mod3;
      longint n16;
      longint l_room, w_all, w_open, o_sum;
      longint c2, base, w, o_eff, num;
      bit all_open;
      bit onu_cls;

      beats.delete();
      stale_count = 0;
      n16 = frame_n % 65536;
      t16 = (frame_n + 2) % 65536;
      t_mod3 = (frame_n + 2) % 3;
      cap = free_words - obstacles * ovh_max;
      if (cap < 0) cap = 0;
      recs = 512 - pinned - obstacles;
      polls = poll_limit;
      cut_pos = 256;
      foreach (opened[o]) opened[o] = 0;

      // sweep order
      for (int i = 0; i < 256; i++) begin
        int o;
        int first;
        int count;
        o = (rot + i) % 256;
        if (!grant_en[o]) continue;
        first = onu_tbl[o][49:40];
        count = onu_tbl[o][60:56];
        for (int k = 0; k < count; k++) begin
          int a;
          a = (first + k) % 1024;
          if (sla[a][127]) begin
            list_onu.push_back(o);
            list_alloc.push_back(a);
            list_end.push_back(0);
          end
        end
        if (list_onu.size() > 0 && list_onu[$] == o) list_end[$] = 1;
      end

      // pass 1
      foreach (list_alloc[i]) begin
        int a;
        int o;
        longint est, lrf, lgf, f, want, g;
        bit polled;
        a = list_alloc[i];
        o = list_onu[i];
        est = ctx[a][23:0];
        lrf = ctx[a][39:24];
        lgf = ctx[a][55:40];
        tot[a] = 0;
        if (stale_frames != 0 && ((n16 - lrf + 65536) % 65536) > stale_frames) begin
          if (est != 0) stale_count++;
          est = 0;
        end
        if (pin_words.exists(a)) est = max2(0, est - pin_words[a]);
        f = fc[a] + sla[a][22:0];
        want = f >> 6;
        fc[a] = f % 64;
        polled = 0;
        if (poll_period != 0 && ((t16 - lgf + 65536) % 65536) >= poll_period && polls > 0) begin
          want   = want + poll_words;
          polled = 1;
        end
        g = take(o, a, want);
        if (polled && g > 0) polls--;
        tot[a] = g;
        est = max2(0, est - g);
        if (a == trace_alloc)
          $display(
              "model: pass 1 want %0d polled %0d g %0d est %0d cap %0d", want, polled, g, est, cap
          );
        ctx[a][23:0] = est[23:0];
      end

      // pass 2
      l_room  = 0;
      w_all   = 0;
      w_open  = 0;
      o_sum   = 0;
      onu_cls = 0;
      foreach (list_alloc[i]) begin
        int a;
        int o;
        longint rem, x, want, g, est, room, weight;
        a   = list_alloc[i];
        o   = list_onu[i];
        rem = ctx[a][23:0];
        x   = ac[a] + sla[a][54:32];
        est = rem;
        if (rem == 0) begin
          ac[a] = x % 64;
        end else begin
          want = min2(x >> 6, rem);
          g = take(o, a, want);
          est = rem - g;
          tot[a] += g;
          if (est == 0) ac[a] = x % 64;
          else if (g < want) ac[a] = min2(x - 64 * g, sla[a][54:32]);
          else ac[a] = x - 64 * g;
        end
        ctx[a][23:0] = est[23:0];
        if (a == trace_alloc)
          $display(
              "model: pass 2 x %0d tot %0d est %0d ac %0d cap %0d", x, tot[a], est, ac[a], cap
          );
        room   = min2(est, max2(0, longint'(sla[a][80:64]) - tot[a]));
        weight = sla[a][95:88];
        if (room > 0 && weight > 0) begin
          onu_cls = 1;
          w_all += weight;
          if ((room << 18) < weight * share_prev) l_room += room;
          else w_open += weight;
        end
        if (list_end[i]) begin
          if (onu_cls && !opened[o]) o_sum += ovh_prof[onu_tbl[o][37:36]];
          onu_cls = 0;
        end
      end

      // share
      c2 = cap;
      all_open = (l_room + o_sum > c2);
      base = all_open ? c2 : c2 - l_room;
      w = all_open ? w_all : w_open;
      o_eff = min2(o_sum, base >> 1);
      num = base - o_eff;
      share = (w == 0) ? 0 : (num << 18) / w;

      // pass 3
      payload = 0;
      records = 0;
      foreach (list_alloc[i]) begin
        int a;
        int o;
        longint est, room, weight, want, g, hist;
        bit    limited;
        beat_t b;
        a = list_alloc[i];
        o = list_onu[i];
        est = ctx[a][23:0];
        room = min2(est, max2(0, longint'(sla[a][80:64]) - tot[a]));
        weight = sla[a][95:88];
        g = 0;
        if (room > 0 && weight > 0) begin
          limited = !all_open && ((room << 18) < weight * share_prev);
          if (limited) begin
            g = take(o, a, room);
          end else begin
            dc[a] = min2(dc[a] + ((weight * share) >> 10), (1 << 25) - 1);
            want = min2(dc[a] >> 8, room);
            g = take(o, a, want);
            dc[a] = dc[a] - 256 * g;
          end
        end
        tot[a] += g;
        est = est - g;
        if (a == trace_alloc)
          $display(
              "model: pass 3 room %0d g %0d tot %0d dc %0d cap %0d", room, g, tot[a], dc[a], cap
          );
        if (est == 0) dc[a] = 0;
        ctx[a][23:0] = est[23:0];
        hist = tot[a] + (pin_words.exists(a) ? pin_words[a] : 0);
        if (hist > 0) ctx[a][55:40] = t16[15:0];
        case (t_mod3)
          0: ctx[a][75:56] = {3'(t16), 17'(hist)};
          1: ctx[a][95:76] = {3'(t16), 17'(hist)};
          default: ctx[a][115:96] = {3'(t16), 17'(hist)};
        endcase
        b.onu   = o;
        b.alloc = a;
        b.words = int'(tot[a]);
        b.prof  = onu_tbl[o][37:36];
        b.first = (i == 0) || (list_onu[i-1] != o);
        b.last  = list_end[i];
        beats.push_back(b);
        payload += b.words;
        if (b.words > 0) records++;
      end

      share_prev = share;
      cut_any = cut_pos < 256;
      rot = cut_any ? (rot + cut_pos) % 256 : (rot + 1) % 256;
    endfunction
  endclass

endpackage
