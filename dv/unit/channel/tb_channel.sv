// =============================================================================
// tb_channel.sv : self-check of the channel and AFE models
// =============================================================================

module tb_channel;
  import nrc_channel_pkg::*;

  string       test_name;
  int unsigned seed;
  bit          finished;

  // ===========================================================================
  // Verdict
  // ===========================================================================
  `include "nrc_unit_verdict.svh"

  function automatic bit close(real value, real expected, real tolerance);
    return (value - expected <= tolerance) && (expected - value <= tolerance);
  endfunction

  // ===========================================================================
  // Tests
  // ===========================================================================
  task automatic test_pulse_peak();
    nrc_channel        channel = new();
    nrc_afe            afe;
    bit                nrz             [$];
    logic       [47:0] word;
    real               half;

    channel.samples_per_bit = 1.75;
    channel.pw50_per_bit    = 2.4;
    channel.amplitude       = 23.4;

    // one rising transition into bit 40, one falling into bit 200
    repeat (40) nrz.push_back(1'b0);
    repeat (160) nrz.push_back(1'b1);
    repeat (100) nrz.push_back(1'b0);
    channel.place(nrz, 30.0);

    if (!close(channel.signal(30.0 + 40 * 1.75), 23.4, 1.0e-3))
      fail($sformatf("peak %f, expected 23.4", channel.signal(30.0 + 40 * 1.75)));
    half = 30.0 + 40 * 1.75 + 0.5 * channel.pw50();
    if (!close(channel.signal(half), 11.7, 1.0e-3))
      fail($sformatf("half-width value %f, expected 11.7", channel.signal(half)));
    if (!close(channel.signal(30.0 + 200 * 1.75), -23.4, 1.0e-3))
      fail($sformatf("negative peak %f", channel.signal(30.0 + 200 * 1.75)));

    // quantized AFE samples at gain 1, transition on sample 104
    channel = new();
    channel.amplitude = 23.4;
    nrz.delete();
    repeat (52) nrz.push_back(1'b0);
    repeat (200) nrz.push_back(1'b1);
    channel.place(nrz, 0.0);
    afe = new(channel);
    for (int w = 0; w < 20; w++) begin
      word = afe.next_word();
      if (w == 13 && $signed(word[0+:6]) != 23)
        fail($sformatf("ADC peak %0d, expected 23", $signed(word[0+:6])));
    end
  endtask

  task automatic test_noise_sigma();
    nrc_channel channel = new();
    localparam int Count = 400000;
    real sum = 0.0;
    real square = 0.0;
    real mean;
    real sigma;

    channel.samples_per_bit = 2.1;
    channel.amplitude       = 18.0;
    channel.snr_db          = 18.5;
    channel.noise_on        = 1'b1;
    for (int n = 0; n < Count; n++) begin
      real value = channel.sample(longint'(n));
      sum += value;
      square += value * value;
    end
    mean  = sum / Count;
    sigma = $sqrt(square / Count - mean * mean);
    $display("noise sigma %f, expected %f, mean %f", sigma, channel.noise_sigma(), mean);
    if (!close(sigma, channel.noise_sigma(), 0.02 * channel.noise_sigma()))
      fail($sformatf("sigma %f, expected %f", sigma, channel.noise_sigma()));
    if (!close(mean, 0.0, 0.02 * channel.noise_sigma())) fail($sformatf("mean %f", mean));
    if (!close(channel.noise_sigma(), 18.0 / (10.0 ** (18.5 / 20.0)) * $sqrt(2.1), 1.0e-9))
      fail("noise sigma formula");
  endtask

  task automatic test_vga_delay();
    nrc_channel        channel = new();
    nrc_afe            afe = new(channel);
    logic       [47:0] word;
    int                expected;

    channel.dc_offset = 5.0;
    afe.set_code(10, 8'd160);
    afe.set_code(20, 8'd96);
    for (int w = 0; w < 40; w++) begin
      word = afe.next_word();
      expected = (w < 14) ? 5 : (w < 24) ? 10 : 3;
      for (int lane = 0; lane < 8; lane++) begin
        if (int'($signed(word[6*lane+:6])) != expected)
          fail($sformatf(
               "word %0d lane %0d: %0d, expected %0d", w, lane, $signed(word[6*lane+:6]), expected
               ));
      end
    end

    // clamp
    channel = new();
    channel.dc_offset = 40.0;
    afe = new(channel);
    word = afe.next_word();
    if ($signed(word[0+:6]) != 31) fail("no clamp at 31");
    channel = new();
    channel.dc_offset = -40.0;
    afe = new(channel);
    word = afe.next_word();
    if ($signed(word[0+:6]) != -32) fail("no clamp at -32");
  endtask

  task automatic test_lowpass();
    nrc_channel        channel = new();
    nrc_afe            afe = new(channel);
    logic       [47:0] word;
    real               level;

    channel.dc_offset = 30.0;
    afe.alpha = 0.25;
    for (int w = 0; w < 4; w++) begin
      word = afe.next_word();
      for (int lane = 0; lane < 8; lane++) begin
        level = 30.0 * (1.0 - 0.75 ** (8 * w + lane + 1));
        if (int'($signed(word[6*lane+:6])) != int'($floor(level + 0.5)))
          fail($sformatf(
               "sample %0d: %0d, expected %f", 8 * w + lane, $signed(word[6*lane+:6]), level));
      end
    end
  endtask

  task automatic test_sector_format();
    nrc_sector_writer writer = new();
    bit               decoded;
    int               span;

    for (int mode = 0; mode < 3; mode++) begin
      writer.precoder     = mode;
      writer.sync_pattern = $urandom;
      writer.sync_length  = nrc_random::range(8, 32);
      writer.pad_bits     = nrc_random::range(16, 40);
      writer.write_random(nrc_random::range(100, 600));

      if (writer.nrz.size() != 128 + writer.sync_length + writer.data.size() + writer.pad_bits)
        fail("sector length");
      for (int j = 0; j < 128; j++) begin
        if (writer.nrz[j] != ((j % 4) < 2)) fail($sformatf("preamble bit %0d", j));
      end

      // postcode and compare
      span = (mode == 0) ? 0 : mode;
      for (int j = 128; j < writer.nrz.size(); j++) begin
        decoded = writer.nrz[j] ^ ((span == 0) ? 1'b0 : writer.nrz[j-span]);
        if (decoded != writer.coded[j-128])
          fail($sformatf("mode %0d bit %0d does not postcode", mode, j));
      end
      for (int j = 0; j < writer.sync_length; j++) begin
        if (writer.coded[j] != writer.sync_pattern[writer.sync_length-1-j]) fail("mark bit order");
      end
      foreach (writer.data[j]) begin
        if (writer.coded[writer.sync_length+j] != writer.data[j]) fail("data placement");
      end

      // 2T pad
      for (int j = writer.nrz.size() - writer.pad_bits; j < writer.nrz.size(); j++) begin
        if (writer.nrz[j] == writer.nrz[j-2]) fail($sformatf("pad bit %0d is not 2T", j));
      end
      if (writer.data_start != 128 + writer.sync_length) fail("data start");
    end
  endtask

  task automatic test_transition_shift();
    nrc_channel channel = new();
    bit         nrz             [$] = '{0, 0, 0, 0, 1, 0, 0, 1, 1, 1, 1, 0, 0, 0, 0};

    channel.samples_per_bit = 2.0;
    channel.nlts_on         = 1'b1;
    channel.place(nrz, 0.0);

    // transitions into bits 4, 5, 7 and 11
    if (channel.center.size() != 4) fail($sformatf("%0d transitions", channel.center.size()));
    if (!close(channel.center[0], 8.0, 1.0e-9)) fail("first transition shifted");
    if (!close(channel.center[1], 10.0 - 0.248, 1.0e-9)) fail("adjacent shift");
    if (!close(channel.center[2], 14.0 - 0.054, 1.0e-9)) fail("second-neighbour shift");
    if (!close(channel.center[3], 22.0, 1.0e-9)) fail("isolated transition shifted");
    if (channel.polarity[0] != 1.0 || channel.polarity[1] != -1.0) fail("polarity");
  endtask

  // ===========================================================================
  // Run
  // ===========================================================================
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "pulse_peak";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    nrc_random::seed(seed);

    case (test_name)
      "pulse_peak":       test_pulse_peak();
      "noise_sigma":      test_noise_sigma();
      "vga_delay":        test_vga_delay();
      "lowpass":          test_lowpass();
      "sector_format":    test_sector_format();
      "transition_shift": test_transition_shift();
      default:            fail("unknown test");
    endcase
    pass();
  end

  // watchdog
  initial begin
    #1000000;
    fail("watchdog");
  end

endmodule
