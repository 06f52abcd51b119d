// Tile choice of the RAM wrappers. The including module defines NKIND and the
// functions tile_d, tile_w and tile_a over its own macro catalogue.

function integer cdiv;
  input integer a;
  input integer b;
  begin
    cdiv = (a + b - 1) / b;
  end
endfunction

// Smallest total macro area; ties go to fewer tiles, then lower index.
function integer pick_kind;
  input integer d;
  input integer w;
  integer k, n, cost, best, best_cost, best_n;
  begin
    best = 0;
    best_n = cdiv(d, tile_d(0)) * cdiv(w, tile_w(0));
    best_cost = best_n * tile_a(0);
    for (k = 1; k < NKIND; k = k + 1) begin
      n = cdiv(d, tile_d(k)) * cdiv(w, tile_w(k));
      cost = n * tile_a(k);
      if ((cost < best_cost) || ((cost == best_cost) && (n < best_n))) begin
        best = k;
        best_cost = cost;
        best_n = n;
      end
    end
    pick_kind = best;
  end
endfunction
