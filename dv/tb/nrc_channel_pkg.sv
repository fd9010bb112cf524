// =============================================================================
// nrc_channel_pkg.sv : sector writer, read channel and AFE models
// =============================================================================

package nrc_channel_pkg;

  // ===========================================================================
  // Random numbers
  // ===========================================================================
  class nrc_random;
    static bit  have_spare;
    static real spare;

    static function void seed(int unsigned value);
      void'($urandom(value));
      have_spare = 1'b0;
    endfunction

    // open interval (0, 1)
    static function real uniform();
      return (real'($urandom) + 0.5) / 4294967296.0;
    endfunction

    // Box-Muller, second value kept for the next call
    static function real normal();
      real radius;
      real angle;
      if (have_spare) begin
        have_spare = 1'b0;
        return spare;
      end
      radius     = $sqrt(-2.0 * $ln(uniform()));
      angle      = 2.0 * 3.14159265358979323846 * uniform();
      spare      = radius * $sin(angle);
      have_spare = 1'b1;
      return radius * $cos(angle);
    endfunction

    static function int range(int low, int high);
      return low + int'($urandom % (high - low + 1));
    endfunction
  endclass

  // ===========================================================================
  // Sector writer
  // ===========================================================================
  class nrc_sector_writer;
    int unsigned        preamble_bits     = 128;
    logic        [31:0] sync_pattern      = 32'h0000_4F1B;
    int unsigned        sync_length       = 16;
    int unsigned        pad_bits          = 16;
    int                 precoder          = 2;
    bit                 zero_pad;

    // results of the last write
    bit                 nrz          [$];
    bit                 coded        [$];
    bit                 data         [$];
    int unsigned        sync_start;
    int unsigned        data_start;

    // +zero_pad writes the pad as coded zeros, which the EPR4 target reads as
    // silence, for the sector-end study of uc1_random. The pad sets how many
    // transitions draw jitter, so every later noise draw of the run changes.
    function new();
      zero_pad = $test$plusargs("zero_pad");
    endfunction

    function void write(const ref bit sector[$]);
      nrz.delete();
      coded.delete();
      data = sector;

      // preamble, written directly as NRZ
      for (int unsigned j = 0; j < preamble_bits; j++) nrz.push_back(((j % 4) < 2) ? 1'b1 : 1'b0);
      sync_start = preamble_bits;
      data_start = preamble_bits + sync_length;

      // mark and data
      for (int j = int'(sync_length) - 1; j >= 0; j--) coded.push_back(sync_pattern[j]);
      foreach (sector[j]) coded.push_back(sector[j]);
      if (zero_pad) repeat (pad_bits) coded.push_back(1'b0);

      // precoder state continues from the preamble
      foreach (coded[j]) nrz.push_back(precode(coded[j]));

      // 2T pad in phase with the last two data bits
      if (!zero_pad) begin
        repeat (pad_bits) begin
          bit value = ~nrz[nrz.size()-2];
          coded.push_back(postcode(value));
          nrz.push_back(value);
        end
      end
    endfunction

    function void write_random(int unsigned bits);
      bit sector[$];
      repeat (bits) sector.push_back(1'($urandom));
      write(sector);
    endfunction

    function bit precode(bit value);
      int size = nrz.size();
      case (precoder)
        1:       return value ^ ((size >= 1) ? nrz[size-1] : 1'b0);
        2:       return value ^ ((size >= 2) ? nrz[size-2] : 1'b0);
        default: return value;
      endcase
    endfunction

    // coded bit of the next NRZ bit
    function bit postcode(bit value);
      int size = nrz.size();
      case (precoder)
        1:       return value ^ nrz[size-1];
        2:       return value ^ nrz[size-2];
        default: return value;
      endcase
    endfunction
  endclass

  // ===========================================================================
  // Read channel
  // ===========================================================================
  // Time is in ADC samples. Every transition is kept in a queue in time order
  // and dropped once it is too far behind the sample instant to matter.
  class nrc_channel;
    real samples_per_bit     = 2.0;
    real pw50_per_bit        = 2.5;
    real amplitude           = 20.0;
    real snr_db              = 30.0;
    bit  noise_on            = 1'b0;
    real jitter              = 0.0;  // sigma of the transition position, in bits
    bit  nlts_on             = 1'b0;
    real dc_offset           = 0.0;

    // state of the medium
    bit  level;
    real written_end;
    bit  transition_1;
    bit  transition_2;

    // transitions in time order
    real center         [$];
    real polarity       [$];
    real last_time;

    function new();
      level       = 1'b0;
      written_end = -1.0e30;
      last_time   = -1.0e30;
    endfunction

    function real pw50();
      return pw50_per_bit * samples_per_bit;
    endfunction

    function real noise_sigma();
      return amplitude / (10.0 ** (snr_db / 20.0)) * $sqrt(samples_per_bit);
    endfunction

    function real pulse(real offset);
      real ratio = 2.0 * offset / pw50();
      return 1.0 / (1.0 + ratio * ratio);
    endfunction

    // Place NRZ bits from time start. The bit before the first one is the
    // level the medium was last left at.
    function void place(const ref bit nrz[$], input real start);
      real spacing = samples_per_bit;

      // shift history only continues across a seamless join
      if (start - written_end > 1.0e-6 || written_end - start > 1.0e-6) begin
        transition_1 = 1'b0;
        transition_2 = 1'b0;
      end

      foreach (nrz[j]) begin
        bit  now;
        real shift;
        now = (nrz[j] != level);
        if (now) begin
          shift = jitter * spacing * nrc_random::normal();
          if (nlts_on) begin
            if (transition_1) shift -= 0.124 * spacing;
            else if (transition_2) shift -= 0.027 * spacing;
          end
          insert(start + j * spacing + shift, nrz[j] ? 1.0 : -1.0);
          level = nrz[j];
        end
        transition_2 = transition_1;
        transition_1 = now;
      end
      written_end = start + nrz.size() * spacing;
    endfunction

    // Keep the queue sorted even when jitter swaps two neighbours.
    function void insert(real time_value, real sign);
      int at = center.size();
      while (at > 0 && center[at-1] > time_value) at--;
      center.insert(at, time_value);
      polarity.insert(at, sign);
    endfunction

    // Noiseless read signal. Instants must not decrease between calls.
    function real signal(real t);
      real reach = 12.0 * pw50();
      real sum = 0.0;
      if (t < last_time) $fatal(1, "nrc_channel: signal instants must not decrease");
      last_time = t;

      // retire transitions far behind
      while (center.size() > 0 && center[0] < t - reach) begin
        void'(center.pop_front());
        void'(polarity.pop_front());
      end

      foreach (center[i]) begin
        if (center[i] > t + reach) break;
        sum += polarity[i] * pulse(t - center[i]);
      end
      return amplitude * sum + dc_offset;
    endfunction

    // ADC sample n at time n, noise included
    function real sample (longint n);
      real value = signal(real'(n));
      if (noise_on) value += noise_sigma() * nrc_random::normal();
      return value;
    endfunction
  endclass

  // ===========================================================================
  // AFE
  // ===========================================================================
  typedef struct {
    longint     clock_edge;
    logic [7:0] code;
  } vga_entry_t;

  class nrc_afe;
    nrc_channel       channel;
    real              alpha            = 1.0;
    longint           word_index;
    real              filtered;
    vga_entry_t       codes       [$];
    logic       [7:0] code_in_use;

    // samples ahead of the quantizer, kept while record_on is set
    bit               record_on        = 1'b0;
    longint           record_first;
    real              recorded    [$];

    function new(nrc_channel channel);
      this.channel = channel;
      word_index   = 0;
      filtered     = 0.0;
      code_in_use  = 8'd128;
    endfunction

    static function real gain(logic [7:0] code);
      return 2.0 ** ((real'(code) - 128.0) / 32.0);
    endfunction

    static function int quantize(real value);
      int level = int'($floor(value + 0.5));
      if (level > 31) return 31;
      if (level < -32) return -32;
      return level;
    endfunction

    // Value seen on vga_code_o after edge t, where edge t captures word t. It
    // takes effect for word t + 4.
    function void set_code(longint clock_edge, logic [7:0] code);
      vga_entry_t entry;
      entry.clock_edge = clock_edge;
      entry.code = code;
      codes.push_back(entry);
    endfunction

    function void select_code();
      while (codes.size() > 0 && codes[0].clock_edge + 4 <= word_index) begin
        code_in_use = codes[0].code;
        void'(codes.pop_front());
      end
    endfunction

    // Next ADC word, lane 0 earliest
    function logic [47:0] next_word();
      logic [47:0] word;
      real         scale;
      select_code();
      scale = gain(code_in_use);
      for (int lane = 0; lane < 8; lane++) begin
        real value = scale * channel.sample(8 * word_index + longint'(lane));
        filtered = filtered + alpha * (value - filtered);
        if (record_on) begin
          if (recorded.size() == 0) record_first = 8 * word_index + longint'(lane);
          recorded.push_back(filtered);
        end
        word[6*lane+:6] = 6'(quantize(filtered));
      end
      word_index++;
      return word;
    endfunction
  endclass

endpackage
