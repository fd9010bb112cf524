// =============================================================================
// nrc_word_source.svh : ADC words and gates, one segment at a time
// =============================================================================

// Words of channel output, or of zero when not active
typedef struct {
  longint words;
  bit     active;
  bit     read_gate;
  bit     servo_gate;
} nrc_segment_t;

class nrc_word_source;

  nrc_channel   channel;
  nrc_afe       afe;

  nrc_segment_t segments    [$];

  // noise level changes, in word order
  longint       snr_words   [$];
  real          snr_values  [$];

  // word counts: the next one produced, those spent in the head segment and
  // the last one with channel output
  longint       next_word;
  longint       used;
  longint       last_active;

  function new();
    restart();
  endfunction

  // Fresh medium and AFE, word numbering from zero again
  function void restart();
    nrc_channel old = channel;
    channel = new();
    if (old != null) begin
      channel.samples_per_bit = old.samples_per_bit;
      channel.pw50_per_bit    = old.pw50_per_bit;
      channel.amplitude       = old.amplitude;
      channel.snr_db          = old.snr_db;
      channel.noise_on        = old.noise_on;
      channel.dc_offset       = old.dc_offset;
    end
    afe = new(channel);
    segments.delete();
    snr_words.delete();
    snr_values.delete();
    next_word   = 0;
    used        = 0;
    last_active = -1_000_000;
  endfunction

  function void add(longint words, bit active, bit read_gate = 1'b0, bit servo_gate = 1'b0);
    nrc_segment_t segment;
    if (words <= 0) return;
    segment.words      = words;
    segment.active     = active;
    segment.read_gate  = read_gate;
    segment.servo_gate = servo_gate;
    segments.push_back(segment);
  endfunction

  // Noise of the channel from the given word on
  function void change_snr(longint word, real snr_db);
    int at = snr_words.size();
    while (at > 0 && snr_words[at-1] > word) at--;
    snr_words.insert(at, word);
    snr_values.insert(at, snr_db);
  endfunction

  // First word of a segment added now
  function longint tail_word();
    longint tail = next_word - used;
    foreach (segments[i]) tail += segments[i].words;
    return tail;
  endfunction

  function bit idle();
    return segments.size() == 0;
  endfunction

  function void next(longint word, output logic [47:0] adc, output bit read_gate,
                     output bit servo_gate);
    if (word != next_word) fail_test($sformatf("word %0d asked, %0d due", word, next_word));
    next_word++;
    while (snr_words.size() > 0 && snr_words[0] <= word) begin
      channel.snr_db = snr_values.pop_front();
      void'(snr_words.pop_front());
    end
    adc        = '0;
    read_gate  = 1'b0;
    servo_gate = 1'b0;
    if (segments.size() == 0) return;

    read_gate  = segments[0].read_gate;
    servo_gate = segments[0].servo_gate;
    if (segments[0].active) begin
      afe.word_index = word;
      adc = afe.next_word();
      last_active = word;
    end

    used++;
    if (used >= segments[0].words) begin
      void'(segments.pop_front());
      used = 0;
    end
  endfunction

endclass
