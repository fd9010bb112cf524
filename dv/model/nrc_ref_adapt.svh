// =============================================================================
// nrc_ref_adapt.svh : live equalizer taps with sign-sign LMS
// =============================================================================

// Edge numbers count word-clock edges from the first word after reset, the
// same numbering as slots. The update of slot t lands at edge t + UpdateEdge,
// and the filter of slot s uses the taps as they stand after edge s + UseEdge.
class nrc_ref_adapt;

  localparam int TapBits = 20;
  localparam int TapFrac = 10;
  localparam int UpdateEdge = 9;
  localparam int UseEdge = 3;
  localparam int HistoryEdges = 64;

  typedef struct {
    longint clock_edge;
    int     delta[Taps];
  } update_t;

  typedef struct {
    longint clock_edge;
    int     tap;
    int     value;
  } write_t;

  // ---------------------------------------------------------------------------
  // Live taps after edge applied_edge, and what is still to land
  // ---------------------------------------------------------------------------
  int      live          [Taps];
  longint  applied_edge;
  update_t updates       [$];
  write_t  writes        [$];

  // ---------------------------------------------------------------------------
  // Sums of the word being equalized
  // ---------------------------------------------------------------------------
  int      sums          [Taps];
  int      bits_summed;

  // ---------------------------------------------------------------------------
  // Recent live taps by edge, for reads that land inside a window of edges
  // ---------------------------------------------------------------------------
  longint  history_edge  [$];
  int      history_taps  [$][Taps];

  // ---------------------------------------------------------------------------
  // Updates landed and lost to writes, and the last update of each tap
  // ---------------------------------------------------------------------------
  longint  updates_landed;
  longint  updates_lost;
  longint  last_update   [Taps];

  function new();
    foreach (live[i]) live[i] = (i == 3) ? (32 << TapFrac) : 0;
    applied_edge   = -1;
    updates_landed = 0;
    updates_lost   = 0;
    foreach (last_update[i]) last_update[i] = -1;
    clear_sums();
  endfunction

  function void clear_sums();
    foreach (sums[i]) sums[i] = 0;
    bits_summed = 0;
  endfunction

  static function int sgn(int value);
    return (value > 0) ? 1 : ((value < 0) ? -1 : 0);
  endfunction

  static function int tap_of(int value);
    return value >>> TapFrac;
  endfunction

  function int tap(int i);
    return tap_of(live[i]);
  endfunction

  function void taps_in_use(output int g[Taps]);
    foreach (g[i]) g[i] = tap(i);
  endfunction

  // ===========================================================================
  // Sums over one word
  // ===========================================================================
  // history[i] is y_{j-i} for the bit just filtered.
  function void add_bit(int error, int history[Taps]);
    int sign = sgn(error);
    foreach (sums[i]) sums[i] += sign * sgn(history[i]);
    bits_summed++;
  endfunction

  // Held taps take no update, so a held tap only changes by a write.
  function void close_word(longint slot, bit enabled, int main, int step);
    update_t update;
    if (enabled) begin
      update.clock_edge = slot + UpdateEdge;
      foreach (update.delta[i]) begin
        bit held = (i == main) || (i == main + 1);
        update.delta[i] = held ? 0 : int'(longint'(sums[i]) <<< step);
      end
      updates.push_back(update);
    end
    clear_sums();
  endfunction

  // ===========================================================================
  // Landing updates and writes edge by edge
  // ===========================================================================
  function void write_at(longint clock_edge, int i, int g);
    write_t entry;
    int     at;
    entry.clock_edge  = clock_edge;
    entry.tap   = i;
    entry.value = g;
    at = writes.size();
    while (at > 0 && writes[at-1].clock_edge > clock_edge) at--;
    writes.insert(at, entry);
  endfunction

  // A write applied at an edge already passed lands at once, after every
  // update that has landed.
  function void write_now(int i, int g);
    advance_all();
    live[i] = g <<< TapFrac;
    record(applied_edge);
  endfunction

  function void advance_to(longint clock_edge);
    while (applied_edge < clock_edge) begin
      longint next = applied_edge + 1;
      bit     written[Taps];
      foreach (written[i]) written[i] = 0;

      // writes of this edge win over its update
      while (writes.size() > 0 && writes[0].clock_edge <= next) begin
        write_t entry = writes.pop_front();
        live[entry.tap] = entry.value <<< TapFrac;
        written[entry.tap] = 1;
      end

      while (updates.size() > 0 && updates[0].clock_edge <= next) begin
        update_t update = updates.pop_front();
        foreach (live[i]) begin
          if (update.delta[i] == 0) continue;
          if (written[i]) begin
            updates_lost++;
            continue;
          end
          live[i] = int'(nrc_sat(longint'(live[i]) - update.delta[i], TapBits));
          last_update[i] = next;
          updates_landed++;
        end
      end

      applied_edge = next;
      record(next);
    end
  endfunction

  // Every update and write still waiting lands in edge order.
  function void advance_all();
    longint last = applied_edge;
    if (updates.size() > 0 && updates[$].clock_edge > last) last = updates[$].clock_edge;
    if (writes.size() > 0 && writes[$].clock_edge > last) last = writes[$].clock_edge;
    advance_to(last);
  endfunction

  function void record(longint clock_edge);
    if (history_edge.size() > 0 && history_edge[$] == clock_edge) begin
      history_taps[$] = live;
      return;
    end
    history_edge.push_back(clock_edge);
    history_taps.push_back(live);
    while (history_edge.size() > HistoryEdges) begin
      void'(history_edge.pop_front());
      void'(history_taps.pop_front());
    end
  endfunction

  // Tap g_i as it stood after edge, or -1024 when the edge is out of the record
  function int tap_after(longint clock_edge, int i);
    for (int k = history_edge.size() - 1; k >= 0; k--) begin
      if (history_edge[k] <= clock_edge) return tap_of(history_taps[k][i]);
    end
    return -1024;
  endfunction

endclass
