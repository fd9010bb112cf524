// =============================================================================
// tb_interp.sv : unit testbench of the interpolator and compactor
// =============================================================================

// NcoLag and DcLag are the cycles by which the NCO word and dc_w of word w
// follow word w itself at the unit ports, as the unit contracts of the
// microarchitecture document give them.
module tb_interp #(
    parameter int NcoLag = 1,
    parameter int DcLag  = 2
);
  import nrc_pkg::*;
  import nrc_channel_pkg::nrc_random;
  import nrc_model_pkg::nrc_ref_interp;

  localparam int LeadWords = 6;
  localparam int TailWords = 200;
  localparam longint WatchdogCycles = 500_000;

  // ===========================================================================
  // DUT
  // ===========================================================================
  logic                                   clk_i = 1'b0;
  logic                                   rst_ni = 1'b0;
  adc_word_t                              word = '0;
  nco_word_t                              nco = '0;
  logic signed [DcWidth-1:0]              dc = '0;
  ip_word_t                               ip_word;
  logic                                   dense_valid;
  logic        [  Lanes-1:0][IpWidth-1:0] dense_data;

  nrc_interp u_interp (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .word_i(word),
      .nco_i (nco),
      .dc_i  (dc),
      .ip_o  (ip_word)
  );

  nrc_compactor #(
      .Lanes(Lanes),
      .Width(IpWidth)
  ) u_compactor (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_count_i (ip_word.count),
      .in_data_i  (ip_word.sample),
      .out_valid_o(dense_valid),
      .out_data_o (dense_data)
  );

  always #1 clk_i = ~clk_i;

  // ===========================================================================
  // Test state
  // ===========================================================================
  typedef struct {
    int sample[8];
    sideband_t     sb;
    int            dc;
    int            count;
    int            index[8];
    int            phase[8];
  } stream_word_t;

  string        test_name;
  int unsigned  seed;
  bit           finished = 1'b0;

  stream_word_t stream          [$];
  int           idle_dc = 0;
  int           expected_samples[$];
  int           expected_count  [$];
  sideband_t    expected_sb     [$];

  longint       cycle = 0;
  int           ip_samples      [$];
  int           ip_count        [$];
  sideband_t    ip_sb           [$];
  longint       ip_cycle        [$];
  longint       nco_cycle       [$];
  int           dense_samples   [$];

  // ===========================================================================
  // Verdict
  // ===========================================================================
  `include "nrc_unit_verdict.svh"

  // ===========================================================================
  // Stimulus helpers
  // ===========================================================================
  function automatic stream_word_t quiet_word();
    stream_word_t quiet;
    foreach (quiet.sample[lane]) begin
      quiet.sample[lane] = 0;
      quiet.index[lane]  = 0;
      quiet.phase[lane]  = 0;
    end
    quiet.sb    = '0;
    quiet.dc    = idle_dc;
    quiet.count = 0;
    return quiet;
  endfunction

  // Positions of count bits at least one sample apart, as an NCO with a step
  // of one sample or more would place them.
  function automatic void place_positions(ref stream_word_t entry, input int count);
    int slot[$];
    int spread = 256 - 32 * (count - 1);
    entry.count = count;
    repeat (count) slot.push_back(nrc_random::range(0, spread - 1));
    slot.sort();
    for (int k = 0; k < count; k++) begin
      int position = slot[k] + 32 * k;
      entry.index[k] = position / 32;
      entry.phase[k] = position % 32;
    end
    for (int k = count; k < 8; k++) begin
      entry.index[k] = nrc_random::range(0, 7);
      entry.phase[k] = nrc_random::range(0, 31);
    end
  endfunction

  function automatic void random_samples(ref stream_word_t entry, input int low, input int high);
    foreach (entry.sample[lane]) entry.sample[lane] = nrc_random::range(low, high);
  endfunction

  function automatic void add_word(int count, int dc_value);
    stream_word_t entry = quiet_word();
    random_samples(entry, -32, 31);
    place_positions(entry, count);
    entry.sb = sideband_t'(nrc_random::range(0, 3));
    entry.dc = dc_value;
    stream.push_back(entry);
  endfunction

  function automatic int random_dc();
    return nrc_random::range(-32768, 32767);
  endfunction

  // NCO recursion of the specification at a fixed step
  function automatic void add_nco_run(int words, int step, int dc_value);
    longint phase = longint'(nrc_random::range(0, step - 1));
    for (int w = 0; w < words; w++) begin
      stream_word_t entry = quiet_word();
      longint       position = phase;
      random_samples(entry, -32, 31);
      entry.sb = sideband_t'(2'b10);
      entry.dc = dc_value;
      while (position < (longint'(8) << StepFrac)) begin
        entry.index[entry.count] = int'(position >> StepFrac);
        entry.phase[entry.count] = int'((position >> (StepFrac - PhaseBits)) & 31);
        entry.count++;
        position += longint'(step);
      end
      phase = position - (longint'(8) << StepFrac);
      stream.push_back(entry);
    end
  endfunction

  // ===========================================================================
  // Expected values
  // ===========================================================================
  function automatic int stream_sample(int w, int lane);
    if (w < 0 || w >= stream.size()) return 0;
    return stream[w].sample[lane];
  endfunction

  function automatic void build_expected();
    int x[24];
    expected_samples.delete();
    expected_count.delete();
    expected_sb.delete();
    foreach (stream[w]) begin
      if (stream[w].count == 0) continue;
      for (int i = 0; i < 24; i++) x[i] = stream_sample(w - 1 + i / 8, i % 8);
      for (int k = 0; k < stream[w].count; k++) begin
        expected_samples.push_back(nrc_ref_interp::y(
                                   x, stream[w].index[k], stream[w].phase[k], stream[w].dc));
      end
      expected_count.push_back(stream[w].count);
      expected_sb.push_back(stream[w].sb);
    end
  endfunction

  // ===========================================================================
  // Driver and monitor
  // ===========================================================================
  function automatic adc_word_t pack_word(int w);
    adc_word_t packed_word = '0;
    if (w < 0 || w >= stream.size()) return packed_word;
    foreach (stream[w].sample[lane]) begin
      packed_word.sample[lane] = adc_sample_t'(stream[w].sample[lane]);
    end
    packed_word.sb = stream[w].sb;
    return packed_word;
  endfunction

  function automatic nco_word_t pack_nco(int w);
    nco_word_t packed_nco = '0;
    if (w < 0 || w >= stream.size()) return packed_nco;
    for (int k = 0; k < 8; k++) begin
      packed_nco.pos[k].index = 3'(stream[w].index[k]);
      packed_nco.pos[k].phase = PhaseBits'(stream[w].phase[k]);
    end
    packed_nco.count = lane_count_t'(stream[w].count);
    packed_nco.sb    = stream[w].sb;
    return packed_nco;
  endfunction

  function automatic logic signed [DcWidth-1:0] pack_dc(int w);
    if (w < 0 || w >= stream.size()) return '0;
    return DcWidth'(stream[w].dc);
  endfunction

  task automatic run_stream();
    int total;
    for (int w = 0; w < LeadWords; w++) stream.push_front(quiet_word());
    repeat (TailWords) stream.push_back(quiet_word());
    total = stream.size();
    build_expected();

    repeat (5) @(posedge clk_i);
    rst_ni <= 1'b1;

    // one word of the stream per cycle, the NCO word and dc lagging
    for (int c = 0; c < total + NcoLag + DcLag; c++) begin
      @(posedge clk_i);
      word <= pack_word(c);
      nco  <= pack_nco(c - NcoLag);
      dc   <= pack_dc(c - DcLag);
    end
    repeat (50) @(posedge clk_i);
  endtask

  always @(posedge clk_i) begin
    cycle++;
    if (cycle > WatchdogCycles) fail($sformatf("watchdog at cycle %0d", cycle));
    if (rst_ni) begin
      if (nco.count != 0) nco_cycle.push_back(cycle);
      if (ip_word.count > 8) fail($sformatf("interpolator count %0d", ip_word.count));
      if (ip_word.count != 0) begin
        for (int k = 0; k < int'(ip_word.count); k++) begin
          ip_samples.push_back(int'($signed(ip_word.sample[k])));
        end
        ip_count.push_back(int'(ip_word.count));
        ip_sb.push_back(ip_word.sb);
        ip_cycle.push_back(cycle);
      end
      if (dense_valid) begin
        for (int lane = 0; lane < Lanes; lane++) begin
          dense_samples.push_back(int'($signed(dense_data[lane])));
        end
      end
    end
  end

  // ===========================================================================
  // Checks
  // ===========================================================================
  function automatic void check_interp();
    int     position = 0;
    longint latency_min = 0;
    longint latency_max = 0;

    if (ip_count.size() != expected_count.size())
      fail($sformatf(
           "%0d non-empty output words, expected %0d", ip_count.size(), expected_count.size()));
    foreach (expected_count[i]) begin
      if (ip_count[i] != expected_count[i])
        fail($sformatf(
             "output word %0d holds %0d bits, expected %0d", i, ip_count[i], expected_count[i]));
      if (ip_sb[i] != expected_sb[i])
        fail($sformatf("output word %0d sideband %b, expected %b", i, ip_sb[i], expected_sb[i]));
      for (int k = 0; k < expected_count[i]; k++) begin
        if (ip_samples[position] != expected_samples[position])
          fail($sformatf(
               "bit %0d (output word %0d lane %0d): got %0d, expected %0d",
               position,
               i,
               k,
               ip_samples[position],
               expected_samples[position]
               ));
        position++;
      end
      if (i == 0 || ip_cycle[i] - nco_cycle[i] < latency_min)
        latency_min = ip_cycle[i] - nco_cycle[i];
      if (i == 0 || ip_cycle[i] - nco_cycle[i] > latency_max)
        latency_max = ip_cycle[i] - nco_cycle[i];
    end
    $display("interpolator: %0d bits in %0d words, latency after nco_i %0d to %0d cycles",
             position, expected_count.size(), latency_min, latency_max);
  endfunction

  function automatic void check_compactor();
    if (dense_samples.size() != 8 * (ip_samples.size() / 8))
      fail($sformatf("%0d dense samples from %0d", dense_samples.size(), ip_samples.size()));
    foreach (dense_samples[i]) begin
      if (dense_samples[i] != ip_samples[i])
        fail($sformatf(
             "dense word %0d lane %0d: got %0d, expected %0d",
             i / 8,
             i % 8,
             dense_samples[i],
             ip_samples[i]
             ));
    end
    $display("compactor: %0d dense words", dense_samples.size() / 8);
  endfunction

  // ===========================================================================
  // Tests
  // ===========================================================================
  task automatic test_random_positions();
    repeat (3000) add_word(nrc_random::range(0, 8), random_dc());
  endtask

  // a seven followed by eights keeps 15 samples in the compactor
  task automatic test_eight_seven();
    int dc_value = random_dc();
    repeat (200) begin
      add_word(8, dc_value);
      add_word(7, dc_value);
    end
    add_word(7, dc_value);
    repeat (500) add_word(8, dc_value);
    repeat (300) add_word(nrc_random::range(7, 8), random_dc());
  endtask

  task automatic test_count_zero();
    int choice;
    repeat (1500) begin
      choice = nrc_random::range(0, 3);
      case (choice)
        0: repeat (nrc_random::range(1, 20)) add_word(0, random_dc());
        1: add_word(nrc_random::range(1, 8), random_dc());
        2: add_word(8, random_dc());
        default: add_word(0, random_dc());
      endcase
    end
  endtask

  task automatic test_long_runs();
    repeat (4) begin
      repeat (nrc_random::range(600, 1200)) add_word(8, random_dc());
      repeat (nrc_random::range(1, 5)) add_word(nrc_random::range(0, 7), random_dc());
    end
  endtask

  task automatic test_nco_steps();
    int step;
    repeat (12) begin
      step = nrc_random::range(int'(StepMin), int'(StepMax));
      add_nco_run(nrc_random::range(100, 300), step, random_dc());
    end
    add_nco_run(400, int'(StepMin), random_dc());
    add_nco_run(400, int'(StepMax), random_dc());
  endtask

  // dc held across the whole stream, independent of DcLag
  task automatic test_dc_constant();
    int dc_value = random_dc();
    idle_dc = dc_value;
    repeat (2000) add_word(nrc_random::range(0, 8), dc_value);
  endtask

  task automatic test_extremes();
    stream_word_t entry;
    repeat (2000) begin
      int dc_value = (nrc_random::range(0, 1) == 1) ? 32767 : -32768;
      add_word(nrc_random::range(0, 8), (nrc_random::range(0, 2) == 0) ? random_dc() : dc_value);
      entry = stream.pop_back();
      foreach (entry.sample[lane]) entry.sample[lane] = (nrc_random::range(0, 1) == 1) ? 31 : -32;
      stream.push_back(entry);
    end
  endtask

  // ===========================================================================
  // Run
  // ===========================================================================
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random_positions";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    nrc_random::seed(seed);
    $display("nco_i lags word_i by %0d, dc_i by %0d", NcoLag, DcLag);

    case (test_name)
      "random_positions": test_random_positions();
      "eight_seven":      test_eight_seven();
      "count_zero":       test_count_zero();
      "long_runs":        test_long_runs();
      "nco_steps":        test_nco_steps();
      "dc_constant":      test_dc_constant();
      "extremes":         test_extremes();
      default:            fail("unknown test");
    endcase

    run_stream();
    check_interp();
    check_compactor();
    pass();
  end

endmodule
