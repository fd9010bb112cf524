// =============================================================================
// nrc_correlator.sv : preamble tone correlation over windows
// =============================================================================

`include "nrc_assert.svh"

module nrc_correlator
  import nrc_pkg::*;
  import nrc_tone_table_pkg::*;
#(
    parameter int unsigned TagWidth = 3
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    // word w in cycle c_w
    input  logic                      word_valid_i,
    input  logic                      search_first_i,
    input  logic                      window_first_i,
    input  logic                      window_last_i,
    input  logic     [  TagWidth-1:0] tag_i,
    input  logic                      win32_i,
    input  logic     [ ToneWidth-1:0] tone_inc_i,
    // words from the window's last word to the load word, 0 to 12
    input  logic     [DelayWidth-1:0] load_lead_i,
    // DC-free samples of word w in cycle c_w+1
    /* verilator lint_off UNUSEDSIGNAL */
    input  xd_word_t                  xd_word_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // another vector for the CORDIC, held until taken
    input  logic                      aux_valid_i,
    input  logic     [  MagWidth-1:0] aux_x_i,
    input  logic     [  MagWidth-1:0] aux_y_i,
    output logic                      aux_ready_o,
    // origin subtracted from a window angle, in the cycle before the result
    input  logic     [AngleWidth-1:0] origin_i,
    // results in order, a window ending in word E in cycle c_E+9
    output logic                      window_valid_o,
    output logic                      aux_valid_o,
    output logic     [  MagWidth-1:0] mag_o,
    output logic     [AngleWidth-1:0] angle_o,
    output logic     [AngleWidth-1:0] delta_o,
    output logic     [AngleWidth-1:0] load_theta_o,
    output logic     [  TagWidth-1:0] tag_o
);

  localparam int unsigned TableIndexWidth = $clog2(ToneEntries);
  localparam int unsigned ProductWidth = XdWidth + ToneValueWidth - 1;
  localparam int unsigned WordSumWidth = ProductWidth + $clog2(Lanes);
  localparam int unsigned WindowSumWidth = WordSumWidth + 2;  // up to 32 samples
  localparam int unsigned ImageWordWidth = ToneValueWidth + $clog2(Lanes);
  localparam int unsigned ImageSumWidth = ImageWordWidth + 2;
  localparam int unsigned ImageWidth = ImageSumWidth + 2;
  localparam int unsigned CleanWidth = WindowSumWidth + ImageWidth + 1;
  localparam int unsigned CleanShift = 12;
  localparam int unsigned LeadWidth = DelayWidth + 1;
  localparam int unsigned PendingDepth = 8;
  // the load phase of a window ending in word E is taken in cycle c_E+2
  localparam int unsigned ThetaLead = 2;

  localparam logic [TableIndexWidth-1:0] QuarterTurn = TableIndexWidth'(ToneEntries / 4);
  localparam logic signed [MagWidth-1:0] CleanMax = {1'b0, {(MagWidth - 1) {1'b1}}};
  localparam logic signed [MagWidth-1:0] CleanMin = {1'b1, {(MagWidth - 1) {1'b0}}};

  typedef logic [ToneWidth-1:0] phase_t;
  typedef logic [TableIndexWidth-1:0] index_t;
  typedef logic signed [ToneValueWidth-1:0] value_t;
  typedef logic signed [ProductWidth-1:0] product_t;
  typedef logic signed [WordSumWidth-1:0] word_sum_t;
  typedef logic signed [WindowSumWidth-1:0] window_sum_t;
  typedef logic signed [ImageWordWidth-1:0] image_word_t;
  typedef logic signed [ImageSumWidth-1:0] image_sum_t;
  typedef logic signed [ImageWidth-1:0] image_t;
  typedef logic signed [CleanWidth-1:0] clean_t;

  typedef struct packed {
    logic                valid;
    logic                window_first;
    logic                window_last;
    logic [TagWidth-1:0] tag;
  } control_t;

  // The range test looks at the bits above the result only, so that no
  // comparator sits in front of the CORDIC's first stage.
  localparam int unsigned HighWidth = CleanWidth - CleanShift - MagWidth + 1;

  function automatic logic signed [MagWidth-1:0] sat_clean(clean_t value);
    logic [HighWidth-1:0] high;
    high = value[CleanWidth-1-:HighWidth];
    if ((high == '0) || (high == '1)) begin
      return value[CleanShift+:MagWidth];
    end
    return value[CleanWidth-1] ? CleanMin : CleanMax;
  endfunction

  // ===========================================================================
  // Reference of the next word
  // ===========================================================================
  // The first window starts with the word after the entry word, so the table
  // values of a word are looked up one cycle ahead of it.
  phase_t lane_phase_q [Lanes];
  phase_t lane_phase   [Lanes];
  index_t cos_index    [Lanes];
  index_t sin_index    [Lanes];
  index_t image_index  [Lanes];
  index_t image_sin    [Lanes];
  phase_t word_step;
  phase_t word_phase_q;
  value_t cos_1_q      [Lanes];
  value_t sin_1_q      [Lanes];
  value_t image_cos_q  [Lanes];
  value_t image_sin_q  [Lanes];

  assign word_step = tone_inc_i << $clog2(Lanes);

  always_comb begin
    for (int k = 0; k < Lanes; k++) begin
      lane_phase[k]  = search_first_i ? phase_t'(k) * tone_inc_i : lane_phase_q[k];
      cos_index[k]   = lane_phase[k][ToneWidth-1-:TableIndexWidth];
      sin_index[k]   = cos_index[k] - QuarterTurn;
      image_index[k] = {cos_index[k][TableIndexWidth-2:0], 1'b0};
      image_sin[k]   = image_index[k] - QuarterTurn;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 0; k < Lanes; k++) begin
        lane_phase_q[k] <= '0;
        cos_1_q[k]      <= '0;
        sin_1_q[k]      <= '0;
        image_cos_q[k]  <= '0;
        image_sin_q[k]  <= '0;
      end
      word_phase_q <= '0;
    end else begin
      for (int k = 0; k < Lanes; k++) begin
        lane_phase_q[k] <= lane_phase[k] + word_step;
        cos_1_q[k]      <= ToneCos[cos_index[k]];
        sin_1_q[k]      <= ToneCos[sin_index[k]];
        image_cos_q[k]  <= ToneCos[image_index[k]];
        image_sin_q[k]  <= ToneCos[image_sin[k]];
      end
      word_phase_q <= lane_phase[0];
    end
  end

  // ===========================================================================
  // Image weight J of the window
  // ===========================================================================
  // J sums E(2k) over the window. It does not depend on the samples, so the
  // word sums run a cycle ahead of the data and the matrix of the window is
  // ready when its sum Z is.
  image_word_t image_word_re;
  image_word_t image_word_im;
  image_word_t image_word_re_q;
  image_word_t image_word_im_q;
  image_sum_t  image_re;
  image_sum_t  image_im;
  image_sum_t  image_re_q;
  image_sum_t  image_im_q;
  control_t    control_1_q;

  always_comb begin
    image_word_re = ((ImageWordWidth'(image_cos_q[0]) + ImageWordWidth'(image_cos_q[1])) +
                     (ImageWordWidth'(image_cos_q[2]) + ImageWordWidth'(image_cos_q[3]))) +
                    ((ImageWordWidth'(image_cos_q[4]) + ImageWordWidth'(image_cos_q[5])) +
                     (ImageWordWidth'(image_cos_q[6]) + ImageWordWidth'(image_cos_q[7])));
    image_word_im = ((ImageWordWidth'(image_sin_q[0]) + ImageWordWidth'(image_sin_q[1])) +
                     (ImageWordWidth'(image_sin_q[2]) + ImageWordWidth'(image_sin_q[3]))) +
                    ((ImageWordWidth'(image_sin_q[4]) + ImageWordWidth'(image_sin_q[5])) +
                     (ImageWordWidth'(image_sin_q[6]) + ImageWordWidth'(image_sin_q[7])));
  end

  // window total up to the word of control_1_q, negated sines for Im J
  assign image_re = (control_1_q.window_first ? '0 : image_re_q) + ImageSumWidth'(image_word_re_q);
  assign image_im = (control_1_q.window_first ? '0 : image_im_q) - ImageSumWidth'(image_word_im_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      image_word_re_q <= '0;
      image_word_im_q <= '0;
      image_re_q      <= '0;
      image_im_q      <= '0;
    end else begin
      image_word_re_q <= image_word_re;
      image_word_im_q <= image_word_im;
      if (control_1_q.valid) begin
        image_re_q <= image_re;
        image_im_q <= image_im;
      end
    end
  end

  // Y = 127*N*Z - J*conj(Z) as a real matrix on (Re Z, Im Z)
  image_t image_11_q;
  image_t image_12_q;
  image_t image_22_q;
  image_t full_weight;

  assign full_weight = win32_i ? ImageWidth'(127 * 32) : ImageWidth'(127 * 16);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      image_11_q <= '0;
      image_12_q <= '0;
      image_22_q <= '0;
    end else begin
      image_11_q <= full_weight - ImageWidth'(image_re);
      image_12_q <= -ImageWidth'(image_im);
      image_22_q <= full_weight + ImageWidth'(image_re);
    end
  end

  // ===========================================================================
  // Products and word sums
  // ===========================================================================
  value_t    cos_2_q     [Lanes];
  value_t    sin_2_q     [Lanes];
  product_t  real_product[Lanes];
  product_t  imag_product[Lanes];
  word_sum_t real_word;
  word_sum_t imag_word;
  word_sum_t real_word_q;
  word_sum_t imag_word_q;
  control_t  control_2_q;

  always_comb begin
    for (int k = 0; k < Lanes; k++) begin
      real_product[k] = ProductWidth'(xd_word_i.sample[k]) * ProductWidth'(cos_2_q[k]);
      imag_product[k] = ProductWidth'(xd_word_i.sample[k]) * ProductWidth'(sin_2_q[k]);
    end

    real_word = ((WordSumWidth'(real_product[0]) + WordSumWidth'(real_product[1])) +
                 (WordSumWidth'(real_product[2]) + WordSumWidth'(real_product[3]))) +
                ((WordSumWidth'(real_product[4]) + WordSumWidth'(real_product[5])) +
                 (WordSumWidth'(real_product[6]) + WordSumWidth'(real_product[7])));
    imag_word = ((WordSumWidth'(imag_product[0]) + WordSumWidth'(imag_product[1])) +
                 (WordSumWidth'(imag_product[2]) + WordSumWidth'(imag_product[3]))) +
                ((WordSumWidth'(imag_product[4]) + WordSumWidth'(imag_product[5])) +
                 (WordSumWidth'(imag_product[6]) + WordSumWidth'(imag_product[7])));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 0; k < Lanes; k++) begin
        cos_2_q[k] <= '0;
        sin_2_q[k] <= '0;
      end
      control_1_q <= '0;
      real_word_q <= '0;
      imag_word_q <= '0;
      control_2_q <= '0;
    end else begin
      for (int k = 0; k < Lanes; k++) begin
        cos_2_q[k] <= cos_1_q[k];
        sin_2_q[k] <= sin_1_q[k];
      end
      control_1_q <= '{
          valid: word_valid_i,
          window_first: window_first_i,
          window_last: window_last_i,
          tag: tag_i
      };
      real_word_q <= real_word;
      imag_word_q <= imag_word;
      control_2_q <= control_1_q;
    end
  end

  // ===========================================================================
  // Window sum and image removal
  // ===========================================================================
  // The imaginary part takes the sine products with a minus sign.
  window_sum_t                real_sum_q;
  window_sum_t                imag_sum_q;
  window_sum_t                real_sum;
  window_sum_t                imag_sum;
  logic                       clean_valid_q;
  logic        [TagWidth-1:0] control_3_tag_q;
  clean_t                     clean_re_q;
  clean_t                     clean_im_q;

  always_comb begin
    real_sum = WindowSumWidth'(real_word_q);
    imag_sum = -WindowSumWidth'(imag_word_q);
    if (!control_2_q.window_first) begin
      real_sum = real_sum_q + WindowSumWidth'(real_word_q);
      imag_sum = imag_sum_q - WindowSumWidth'(imag_word_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      real_sum_q    <= '0;
      imag_sum_q    <= '0;
      clean_valid_q <= 1'b0;
      control_3_tag_q <= '0;
      clean_re_q    <= '0;
      clean_im_q    <= '0;
    end else begin
      if (control_2_q.valid) begin
        real_sum_q <= real_sum;
        imag_sum_q <= imag_sum;
      end
      clean_valid_q <= control_2_q.valid && control_2_q.window_last;
      control_3_tag_q <= control_2_q.tag;
      clean_re_q    <= CleanWidth'(image_11_q) * CleanWidth'(real_sum) +
                       CleanWidth'(image_12_q) * CleanWidth'(imag_sum);
      clean_im_q    <= CleanWidth'(image_12_q) * CleanWidth'(real_sum) +
                       CleanWidth'(image_22_q) * CleanWidth'(imag_sum);
    end
  end

  // ===========================================================================
  // Magnitude and angle
  // ===========================================================================
  // Windows have the CORDIC first. An aux vector waits for a free cycle, and
  // a FIFO carries each vector's tag and load phase to its result.
  typedef struct packed {
    logic                  aux;
    logic [TagWidth-1:0]   tag;
    logic [AngleWidth-1:0] theta;
  } pending_t;

  logic                                     vector_valid;
  logic signed [              MagWidth-1:0] vector_x;
  logic signed [              MagWidth-1:0] vector_y;
  logic                                     cordic_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [              MagWidth+1:0] cordic_mag;
  /* verilator lint_on UNUSEDSIGNAL */
  phase_t                                   lead_step_q;
  logic signed [               LeadWidth:0] lead_words;
  logic        [            AngleWidth-1:0] load_theta;
  logic        [            AngleWidth-1:0] load_theta_q;
  logic                                     theta_take;
  pending_t                                 pending_in;
  pending_t                                 pending_out;
  logic                                     pending_empty;
  logic                                     pending_full;
  logic        [$clog2(PendingDepth+1)-1:0] pending_count;

  assign aux_ready_o  = !clean_valid_q;
  assign vector_valid = clean_valid_q || aux_valid_i;
  assign vector_x     = clean_valid_q ? sat_clean(clean_re_q) : $signed(aux_x_i);
  assign vector_y     = clean_valid_q ? sat_clean(clean_im_q) : $signed(aux_y_i);

  nrc_cordic #(
      .InWidth(MagWidth)
  ) u_cordic (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (vector_valid),
      .x_i     (vector_x),
      .y_i     (vector_y),
      .offset_i(origin_i),
      .valid_o (cordic_valid),
      .mag_o   (cordic_mag),
      .angle_o (angle_o),
      .delta_o (delta_o)
  );

  // Reference phase at lane 0 of the load word, from the phase of word E+2.
  // A search entry on word E+2 restarts the reference from word E+3 on, while
  // a find of the previous search still needs that search's reference. The
  // phase is therefore taken in cycle c_E+2 and held for the vector.
  assign lead_words = $signed({2'b00, load_lead_i}) - (LeadWidth + 1)'(ThetaLead);
  assign load_theta = AngleWidth'((word_phase_q + lead_step_q) >> (ToneWidth - AngleWidth));
  assign theta_take = control_2_q.valid && control_2_q.window_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lead_step_q  <= '0;
      load_theta_q <= '0;
    end else begin
      lead_step_q <= phase_t'(lead_words) * word_step;
      if (theta_take) begin
        load_theta_q <= load_theta;
      end
    end
  end

  assign pending_in = '{aux: !clean_valid_q, tag: control_3_tag_q, theta: load_theta_q};

  nrc_fifo #(
      .Width($bits(pending_t)),
      .Depth(PendingDepth)
  ) u_pending (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (vector_valid),
      .data_i (pending_in),
      .pop_i  (cordic_valid),
      .data_o (pending_out),
      .empty_o(pending_empty),
      .full_o (pending_full),
      .count_o(pending_count)
  );

  assign window_valid_o = cordic_valid && !pending_out.aux;
  assign aux_valid_o    = cordic_valid && pending_out.aux;
  assign mag_o          = MagWidth'(cordic_mag);
  assign load_theta_o   = pending_out.theta;
  assign tag_o          = pending_out.tag;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  function automatic logic signed [MagWidth-1:0] sat_compare(clean_t value);
    clean_t shifted;
    shifted = value >>> CleanShift;
    if (shifted > CleanWidth'(CleanMax)) begin
      return CleanMax;
    end else if (shifted < CleanWidth'(CleanMin)) begin
      return CleanMin;
    end
    return MagWidth'(shifted);
  endfunction

  `NRC_ASSERT(RealSaturationExact_A, !clean_valid_q || (vector_x == sat_compare(clean_re_q)))
  `NRC_ASSERT(ImagSaturationExact_A, !clean_valid_q || (vector_y == sat_compare(clean_im_q)))
  `NRC_ASSERT(WindowOfTwoWords_A,
              !(control_2_q.valid && control_2_q.window_last && control_2_q.window_first))
  `NRC_ASSERT(MagnitudeFits_A, !cordic_valid || (cordic_mag[MagWidth+1:MagWidth] == '0))
  `NRC_ASSERT(ResultHasTag_A, !cordic_valid || !pending_empty)
  `NRC_ASSERT(TagRoom_A, !(vector_valid && pending_full))
  `NRC_ASSERT(NoEntryAfterWindowEnd_A, theta_take |-> !$past(search_first_i))
  `NRC_ASSERT(TagsWithinLatency_A, pending_count <= ($bits(pending_count))'(PendingDepth - 1))

endmodule
