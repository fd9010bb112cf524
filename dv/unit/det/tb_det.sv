// =============================================================================
// tb_det.sv : unit testbench of the sliding-block detector
// =============================================================================

module tb_det;
  import nrc_pkg::*;
  import nrc_channel_pkg::nrc_random;
  import nrc_model_pkg::nrc_ref_det;

  localparam int BlockWords = 4;
  localparam int DrainCycles = 1000;
  localparam longint WatchdogCycles = 2_000_000;
  localparam longint Unreached = 64'sh0100_0000_0000_0000;

  // ===========================================================================
  // DUT
  // ===========================================================================
  logic        clk_i = 1'b0;
  logic        rst_ni = 1'b0;
  target_t     target = '0;
  postcoder_e  postcoder = PostNone;
  logic        in_valid = 1'b0;
  dense_word_t in_word = '0;
  logic        out_valid;
  det_word_t   out_word;

  nrc_det u_det (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .target_i   (target),
      .postcoder_i(postcoder),
      .in_valid_i (in_valid),
      .in_i       (in_word),
      .out_valid_o(out_valid),
      .out_o      (out_word)
  );

  always #1 clk_i = ~clk_i;

  // ===========================================================================
  // Test state
  // ===========================================================================
  string       test_name;
  int unsigned seed;
  bit          finished = 1'b0;

  int          coef            [4];
  int          unit;
  int          mode;
  real         idle_rate;

  bit          data_bits       [$];
  bit          nrz_bits        [$];
  int          samples         [$];
  bit          expected_bits   [$];

  longint      cycle = 0;
  longint      in_cycle        [$];
  longint      out_cycle       [$];
  bit          out_bits        [$];
  int          out_samples     [$];

  // ===========================================================================
  // Verdict
  // ===========================================================================
  `include "nrc_unit_verdict.svh"

  // ===========================================================================
  // Stimulus helpers
  // ===========================================================================
  function automatic void set_target(int f0, int f1, int f2, int f3, int u);
    coef = '{f0, f1, f2, f3};
    unit = u;
  endfunction

  // largest |q| of the target
  function automatic int peak_output();
    int peak = 0;
    foreach (coef[i]) peak += (coef[i] < 0) ? -coef[i] : coef[i];
    return peak;
  endfunction

  function automatic void random_target();
    int peak;
    do begin
      foreach (coef[i]) coef[i] = nrc_random::range(-4, 3);
      peak = peak_output();
    end while (peak == 0);
    unit = nrc_random::range(1, (63 / peak > 31) ? 31 : 63 / peak);
  endfunction

  function automatic int level(int j);
    return (j >= 0 && nrz_bits[j]) ? 1 : -1;
  endfunction

  function automatic int target_output(int j);
    int q = 0;
    for (int i = 0; i < 4; i++) q += coef[i] * level(j - i);
    return q;
  endfunction

  function automatic int span();
    return (mode == 1 || mode == 2) ? mode : 0;
  endfunction

  function automatic void precode();
    nrz_bits.delete();
    foreach (data_bits[j]) begin
      bit prior = (span() != 0 && j >= span()) ? nrz_bits[j-span()] : 1'b0;
      nrz_bits.push_back(data_bits[j] ^ prior);
    end
  endfunction

  function automatic void postcode(const ref bit nrz[$], ref bit data[$]);
    data.delete();
    foreach (nrz[j]) begin
      bit prior = (span() != 0 && j >= span()) ? nrz[j-span()] : 1'b0;
      data.push_back(nrz[j] ^ prior);
    end
  endfunction

  function automatic int clamp_sample(real value);
    int level = int'($floor(value + 0.5));
    if (level > 63) return 63;
    if (level < -64) return -64;
    return level;
  endfunction

  function automatic int shaped(int j, real sigma);
    real value = unit * target_output(j);
    if (sigma > 0.0) value += sigma * nrc_random::normal();
    return clamp_sample(value);
  endfunction

  function automatic void random_data(int bits);
    data_bits.delete();
    repeat (bits) data_bits.push_back(1'($urandom));
  endfunction

  function automatic void shape_all(real sigma);
    samples.delete();
    foreach (nrz_bits[j]) samples.push_back(shaped(j, sigma));
  endfunction

  // ===========================================================================
  // Full-length Viterbi
  // ===========================================================================
  // Eight states 4*b[j-2] + 2*b[j-1] + b[j], squared-error branch metric,
  // started in state 0 because every bit before the stream is zero.
  function automatic void full_viterbi(ref bit nrz[$]);
    int           count = samples.size();
    longint       metric                 [ 8];
    longint       next_metric            [ 8];
    byte unsigned from                   [];
    int           state;

    from = new[count * 8];
    foreach (metric[s]) metric[s] = (s == 0) ? 0 : Unreached;

    for (int j = 0; j < count; j++) begin
      for (int next_state = 0; next_state < 8; next_state++) begin
        longint best = Unreached * 4;
        int     best_state = 0;
        for (int oldest = 0; oldest < 2; oldest++) begin
          int     state_from = (next_state >> 1) | (oldest << 2);
          int     q;
          int     error;
          longint candidate;
          q = coef[0] * (next_state[0] ? 1 : -1) + coef[1] * (state_from[0] ? 1 : -1) +
              coef[2] * (state_from[1] ? 1 : -1) + coef[3] * (state_from[2] ? 1 : -1);
          error = samples[j] - unit * q;
          candidate = metric[state_from] + longint'(error * error);
          if (candidate < best) begin
            best       = candidate;
            best_state = state_from;
          end
        end
        next_metric[next_state] = best;
        from[j*8+next_state]    = byte'(best_state);
      end
      metric = next_metric;
    end

    // trace back from the best final state
    state = 0;
    foreach (metric[s]) if (metric[s] < metric[state]) state = s;
    nrz.delete();
    for (int j = count - 1; j >= 0; j--) begin
      nrz.push_front(state[0]);
      state = int'(from[j*8+state]);
    end
  endfunction

  // ===========================================================================
  // Driver and monitor
  // ===========================================================================
  task automatic run_stream();
    int words = samples.size() / 8;

    postcoder   <= postcoder_e'(mode);
    target.unit <= UnitWidth'(unit);
    for (int i = 0; i < 4; i++) target.coef[i] <= target_coef_t'(coef[i]);
    repeat (5) @(posedge clk_i);
    rst_ni <= 1'b1;
    repeat (3) @(posedge clk_i);

    for (int w = 0; w < words;) begin
      @(posedge clk_i);
      if (nrc_random::uniform() < idle_rate) begin
        in_valid <= 1'b0;
        in_word  <= '0;
      end else begin
        dense_word_t word;
        for (int lane = 0; lane < 8; lane++) word.sample[lane] = eq_sample_t'(samples[8*w+lane]);
        in_valid <= 1'b1;
        in_word  <= word;
        w++;
      end
    end
    @(posedge clk_i);
    in_valid <= 1'b0;
    in_word  <= '0;
    repeat (DrainCycles) @(posedge clk_i);
  endtask

  always @(posedge clk_i) begin
    cycle++;
    if (cycle > WatchdogCycles) fail($sformatf("watchdog at cycle %0d", cycle));
    if (rst_ni && in_valid) in_cycle.push_back(cycle);
    if (rst_ni && out_valid) begin
      out_cycle.push_back(cycle);
      for (int lane = 0; lane < 8; lane++) begin
        out_bits.push_back(out_word.data[lane]);
        out_samples.push_back(int'(out_word.sample[lane]));
      end
    end
  end

  // ===========================================================================
  // Checks
  // ===========================================================================
  // A block of 32 bits is decided only once the next block has arrived.
  function automatic void check_count_and_samples();
    int words = in_cycle.size();
    int decided_words = 0;

    if (words >= 2 * BlockWords) decided_words = BlockWords * ((words - BlockWords) / BlockWords);
    if (words != samples.size() / 8)
      fail($sformatf("%0d words taken, %0d driven", words, samples.size() / 8));
    if (out_cycle.size() != decided_words)
      fail($sformatf(
           "%0d output words from %0d input words, expected %0d",
           out_cycle.size(),
           words,
           decided_words
           ));
    foreach (out_samples[i]) begin
      if (out_samples[i] != samples[i])
        fail($sformatf("sample of bit %0d: got %0d, expected %0d", i, out_samples[i], samples[i]));
    end
  endfunction

  function automatic void check_bits(string source);
    if (expected_bits.size() < out_bits.size())
      fail($sformatf("%s gives %0d bits, DUT %0d", source, expected_bits.size(), out_bits.size()));
    foreach (out_bits[i]) begin
      if (out_bits[i] != expected_bits[i])
        fail($sformatf(
             "bit %0d (block %0d): got %0d, expected %0d from %s",
             i,
             i / 32,
             out_bits[i],
             expected_bits[i],
             source
             ));
    end
  endfunction

  // samples and DUT bits for offline study of a failing case
  function automatic void dump_stream();
    string path;
    int    file;
    if (!$value$plusargs("dump=%s", path)) return;
    file = $fopen(path, "w");
    $fdisplay(file, "target %0d %0d %0d %0d %0d postcoder %0d", coef[0], coef[1], coef[2], coef[3],
              unit, mode);
    foreach (samples[j]) begin
      $fdisplay(file, "%0d %0d", samples[j], (j < out_bits.size()) ? int'(out_bits[j]) : -1);
    end
    $fclose(file);
  endfunction

  function automatic void report_latency();
    longint after_block = 0;
    longint after_decision = 0;
    for (int k = 0; BlockWords * k + 3 < out_cycle.size(); k++) begin
      longint done = out_cycle[BlockWords*k+3];
      if (done - in_cycle[BlockWords*k+3] > after_block)
        after_block = done - in_cycle[BlockWords*k+3];
      if (done - in_cycle[BlockWords*k+7] > after_decision)
        after_decision = done - in_cycle[BlockWords*k+7];
    end
    $display("latency: last word of a block to its last output word, max %0d cycles", after_block);
    $display("latency: last word of the next block to the same output word, max %0d cycles",
             after_decision);
  endfunction

  function automatic void report_throughput();
    longint busy;
    if (out_cycle.size() == 0) return;
    busy = out_cycle[$] - out_cycle[0] + 1;
    $display("throughput: %0d output words in %0d cycles", out_cycle.size(), busy);
    if (busy > longint'(out_cycle.size()) + 16)
      fail($sformatf("%0d idle output cycles at full input rate", busy - longint'(out_cycle.size())
           ));
  endfunction

  // ===========================================================================
  // Tests
  // ===========================================================================
  task automatic test_noiseless(bit extended);
    if (extended) set_target(1, 1, -1, -1, nrc_random::range(1, 15));
    else set_target(1, 0, -1, 0, nrc_random::range(1, 31));
    mode      = nrc_random::range(0, 3);
    idle_rate = 0.3;
    random_data(8 * nrc_random::range(3000, 3200));
    precode();
    shape_all(0.0);
    expected_bits = data_bits;
    run_stream();
    dump_stream();
    check_count_and_samples();
    check_bits("written data");
    report_latency();
  endtask

  task automatic test_zero_runs();
    set_target(1, 0, -1, 0, nrc_random::range(1, 31));
    mode      = 2;
    idle_rate = 0.2;

    // runs of 101 to 400 zeros between random stretches, one at bit 0
    data_bits.delete();
    while (data_bits.size() < 24000) begin
      repeat (nrc_random::range(101, 400)) data_bits.push_back(1'b0);
      repeat (nrc_random::range(1, 300)) data_bits.push_back(1'($urandom));
    end
    while (data_bits.size() % 8 != 0) data_bits.push_back(1'($urandom));
    precode();
    shape_all(0.0);
    expected_bits = data_bits;
    run_stream();
    dump_stream();
    check_count_and_samples();
    check_bits("written data");
    report_latency();
  endtask

  task automatic test_noisy_vs_model();
    nrc_ref_det reference = new();
    int         kind;
    real        sigma;
    bit         decided;
    int         sample;

    kind = nrc_random::range(0, 2);
    case (kind)
      0:       set_target(1, 0, -1, 0, nrc_random::range(1, 31));
      1:       set_target(1, 1, -1, -1, nrc_random::range(1, 15));
      default: random_target();
    endcase
    mode      = nrc_random::range(0, 3);
    idle_rate = 0.25;
    $display("target %0d %0d %0d %0d unit %0d, postcoder %0d", coef[0], coef[1], coef[2], coef[3],
             unit, mode);

    // data with zero runs, then segments of differing noise
    data_bits.delete();
    while (data_bits.size() < 16000) begin
      if (nrc_random::range(0, 3) == 0)
        repeat (nrc_random::range(20, 200)) data_bits.push_back(1'b0);
      else repeat (nrc_random::range(20, 600)) data_bits.push_back(1'($urandom));
    end
    while (data_bits.size() % 8 != 0) data_bits.push_back(1'b0);
    precode();

    samples.delete();
    while (samples.size() < nrz_bits.size()) begin
      int length = nrc_random::range(16, 800);
      kind  = nrc_random::range(0, 3);
      sigma = 12.0 * nrc_random::uniform();
      for (int i = 0; i < length && samples.size() < nrz_bits.size(); i++) begin
        int j = samples.size();
        case (kind)
          0:       samples.push_back(shaped(j, sigma));
          1:       samples.push_back(nrc_random::range(-64, 63));
          2:       samples.push_back(shaped(j, 0.0));
          default: samples.push_back(shaped(j, 2.0 * sigma));
        endcase
      end
    end

    reference.set_target(coef, unit);
    reference.set_postcoder(mode);
    foreach (samples[j]) reference.push(samples[j]);
    expected_bits.delete();
    forever begin
      if (!reference.pop(decided, sample)) break;
      if (sample != samples[expected_bits.size()])
        fail($sformatf(
             "model returns sample %0d for bit %0d, pushed %0d",
             sample,
             expected_bits.size(),
             samples[expected_bits.size()]
             ));
      expected_bits.push_back(decided);
    end

    run_stream();
    dump_stream();
    check_count_and_samples();
    if (expected_bits.size() != out_bits.size())
      fail($sformatf("model decided %0d bits, DUT %0d", expected_bits.size(), out_bits.size()));
    check_bits("model");
    report_latency();
  endtask

  // The sliding-block detector sees 16 bits before each block and the end
  // state is chosen with 32 bits after it, so it may only differ from a
  // full-length Viterbi where a survivor merges later than that. Allowed:
  // disagreement on at most one bit in 1000, and at most twice the errors of
  // the full-length Viterbi plus eight bits (one short error event).
  task automatic test_noisy_vs_viterbi();
    bit viterbi_nrz[$];
    bit viterbi_bits[$];
    int disagree = 0;
    int dut_errors = 0;
    int viterbi_errors = 0;
    int limit;
    real sigma;

    if (seed % 2 == 0) set_target(1, 0, -1, 0, 16);
    else set_target(1, 1, -1, -1, 12);
    mode      = 2 - int'(seed % 2);
    sigma     = 6.5;
    idle_rate = 0.1;
    random_data(8 * 6000);
    precode();
    shape_all(sigma);

    full_viterbi(viterbi_nrz);
    postcode(viterbi_nrz, viterbi_bits);
    expected_bits = viterbi_bits;

    run_stream();
    dump_stream();
    check_count_and_samples();
    foreach (out_bits[i]) begin
      disagree += int'(out_bits[i] != viterbi_bits[i]);
      dut_errors += int'(out_bits[i] != data_bits[i]);
      viterbi_errors += int'(viterbi_bits[i] != data_bits[i]);
    end
    $display("target %0d %0d %0d %0d unit %0d, sigma %0.2f", coef[0], coef[1], coef[2], coef[3],
             unit, sigma);
    $display("%0d bits, errors DUT %0d Viterbi %0d, %0d differ", out_bits.size(), dut_errors,
             viterbi_errors, disagree);
    if (out_bits.size() == 0) fail("no bits decided");
    limit = out_bits.size() / 1000;
    if (disagree > limit)
      fail($sformatf("%0d disagreements in %0d bits, limit %0d", disagree, out_bits.size(), limit));
    if (disagree > 2 * viterbi_errors + 8)
      fail($sformatf("%0d disagreements against %0d Viterbi errors", disagree, viterbi_errors));
    report_latency();
  endtask

  task automatic test_full_rate();
    if (seed % 2 == 0) set_target(1, 0, -1, 0, nrc_random::range(1, 31));
    else set_target(1, 1, -1, -1, nrc_random::range(1, 15));
    mode      = 2;
    idle_rate = 0.0;
    random_data(8 * 24003);
    precode();
    shape_all(0.0);
    expected_bits = data_bits;
    run_stream();
    dump_stream();
    check_count_and_samples();
    check_bits("written data");
    report_throughput();
    report_latency();
  endtask

  // ===========================================================================
  // Run
  // ===========================================================================
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "noiseless_pr4";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    nrc_random::seed(seed);

    case (test_name)
      "noiseless_pr4":    test_noiseless(1'b0);
      "noiseless_epr4":   test_noiseless(1'b1);
      "zero_runs":        test_zero_runs();
      "noisy_vs_model":   test_noisy_vs_model();
      "noisy_vs_viterbi": test_noisy_vs_viterbi();
      "full_rate":        test_full_rate();
      default:            fail("unknown test");
    endcase
    pass();
  end

endmodule
