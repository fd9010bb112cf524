// =============================================================================
// nrc_ref_det.svh : sliding-block Viterbi detector reference class
// =============================================================================

class nrc_ref_det;

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  int                 coef                [4];
  int                 unit;
  int                 postcoder;

  // ---------------------------------------------------------------------------
  // Samples, bit index of samples[0] is sample_base
  // ---------------------------------------------------------------------------
  int                 samples             [$];
  longint             sample_base;
  longint             pushed;

  // ---------------------------------------------------------------------------
  // Engine of the previous block
  // ---------------------------------------------------------------------------
  bit                 have_previous;
  longint             previous_metric     [8];
  logic        [47:0] previous_path       [8];

  // ---------------------------------------------------------------------------
  // Decisions
  // ---------------------------------------------------------------------------
  int unsigned        end_state;
  int unsigned        end_states[longint];
  bit                 nrz_last            [2];
  bit                 out_data            [$];
  int                 out_sample          [$];

  // Target and postcoder start at the register reset values (PR4, 1+D^2).
  function new();
    coef = '{1, 0, -1, 0};
    unit = 16;
    postcoder = 2;
    sample_base = 0;
    pushed = 0;
    have_previous = 0;
    end_state = 0;
    nrz_last = '{0, 0};
  endfunction

  function void set_target(int f[4], int u);
    coef = f;
    unit = u;
  endfunction

  function void set_postcoder(int mode);
    postcoder = mode;
  endfunction

  function int sample_at(longint index);
    if (index < sample_base) return 0;
    return samples[index-sample_base];
  endfunction

  // branch metric of one bit, newest bit first
  function longint branch(int z, bit b0, bit b1, bit b2, bit b3);
    longint q = (b0 ? coef[0] : -coef[0]) + (b1 ? coef[1] : -coef[1])
              + (b2 ? coef[2] : -coef[2]) + (b3 ? coef[3] : -coef[3]);
    return longint'(unit) * q * q - 2 * longint'(z) * q;
  endfunction

  // ===========================================================================
  // One engine over the window of block k
  // ===========================================================================
  function void run_engine(longint k, output longint metric[8], output logic [47:0] path[8]);
    longint        next_metric                [8];
    logic   [47:0] next_path                  [8];
    longint        first = BlockBits * k - 16;

    foreach (metric[s]) begin
      metric[s] = 0;
      path[s]   = '0;
    end

    for (int n = 0; n < WindowBits / 2; n++) begin
      int z1 = sample_at(first + 2 * n);
      int z2 = sample_at(first + 2 * n + 1);
      for (int s_next = 0; s_next < 8; s_next++) begin
        bit     b0 = s_next[2];
        bit     b1 = s_next[1];
        bit     b2 = s_next[0];
        bit     found = 0;
        longint best = 0;
        int     best_state = 0;

        // predecessors in ascending order, so a tie keeps the lowest
        for (int high = 0; high < 4; high++) begin
          int s = 2 * high + b0;
          longint first_cost = branch(z1, b1, b0, s[1], s[2]);
          longint second_cost = branch(z2, b2, b1, b0, s[1]);
          longint candidate = metric[s] + first_cost + second_cost;
          if (!found || candidate < best) begin
            found = 1;
            best = candidate;
            best_state = s;
          end
        end

        next_metric[s_next] = best;
        next_path[s_next] = path[best_state];
        next_path[s_next][2*n] = b1;
        next_path[s_next][2*n+1] = b2;
      end
      metric = next_metric;
      path   = next_path;
    end
  endfunction

  function int unsigned tail_state(logic [47:0] path);
    return {path[13], path[14], path[15]};
  endfunction

  // ===========================================================================
  // End state of the previous block and its 32 decided bits
  // ===========================================================================
  function void decide(longint k, longint metric[8], logic [47:0] path[8]);
    longint      minimum = metric[0];
    bit          named               [8];
    bit          best_metric         [8];
    bit          continued           [8];
    longint      lowest = 0;
    bit          found = 0;
    bit          any_continued = 0;
    int unsigned chosen = 0;

    foreach (metric[s]) if (metric[s] < minimum) minimum = metric[s];
    foreach (named[e]) begin
      named[e] = 0;
      best_metric[e] = 0;
      continued[e] = 0;
    end
    foreach (metric[s]) if (metric[s] == minimum) named[tail_state(path[s])] = 1;

    // rule 1, lowest metric in the previous engine
    foreach (named[e]) begin
      if (named[e] && (!found || previous_metric[e] < lowest)) begin
        found  = 1;
        lowest = previous_metric[e];
      end
    end
    foreach (named[e]) best_metric[e] = named[e] && previous_metric[e] == lowest;

    // rule 2, continues the previous end state
    foreach (named[e]) begin
      continued[e] = best_metric[e] && tail_state(previous_path[e]) == end_state;
      any_continued |= continued[e];
    end

    // rule 3, lowest state
    for (int e = 7; e >= 0; e--) begin
      if (any_continued ? continued[e] : best_metric[e]) chosen = e;
    end

    end_state = chosen;
    end_states[k-1] = chosen;

    for (int i = 16; i < WindowBits; i++) begin
      bit b = previous_path[chosen][i];
      bit d;
      case (postcoder)
        1: d = b ^ nrz_last[0];
        2: d = b ^ nrz_last[1];
        default: d = b;
      endcase
      nrz_last[1] = nrz_last[0];
      nrz_last[0] = b;
      out_data.push_back(d);
      out_sample.push_back(sample_at(BlockBits * (k - 1) + i - 16));
    end
  endfunction

  // ===========================================================================
  // Stream interface
  // ===========================================================================
  function void push(int z);
    longint        metric[8];
    logic   [47:0] path  [8];

    samples.push_back(z);
    pushed++;
    if (pushed % BlockBits != 0) return;

    begin
      longint k = pushed / BlockBits - 1;
      run_engine(k, metric, path);
      if (have_previous) begin
        decide(k, metric, path);

        // keep samples from the first bit not yet emitted
        while (sample_base < BlockBits * k) begin
          void'(samples.pop_front());
          sample_base++;
        end
      end
      previous_metric = metric;
      previous_path   = path;
      have_previous   = 1;
    end
  endfunction

  function bit pop(output bit d, output int z);
    d = 0;
    z = 0;
    if (out_data.size() == 0) return 0;
    d = out_data.pop_front();
    z = out_sample.pop_front();
    return 1;
  endfunction

  function int unsigned decided_end_state(int k);
    if (k < 0) return 0;
    if (!end_states.exists(k)) return 0;
    return end_states[k];
  endfunction

endclass
