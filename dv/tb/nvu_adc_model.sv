// ============================================================================
// nvu_adc_model.sv : two-chain 8-bit ADC with stepped gain
// ============================================================================

module nvu_adc_model #(
    parameter integer LANES    = 8,
    parameter integer CHAINS   = 2,
    parameter integer ADC_W    = 8,
    parameter integer GAIN_W   = 5,
    parameter integer GAIN_LAT = 4,
    parameter integer GAIN_REF = 16,
    parameter real    STEP_DB  = 3.0
) (
    input  logic                             clk,
    input  real                              ana_i     [CHAINS][LANES],
    input  real                              ana_q     [CHAINS][LANES],
    input  longint                           ana_cycle,
    input  logic [CHAINS*GAIN_W-1:0]         afe_gain,
    output logic [CHAINS*LANES*ADC_W-1:0]    adc_i,
    output logic [CHAINS*LANES*ADC_W-1:0]    adc_q,
    output longint                           adc_cycle
);

  localparam integer CODE_MAX = (1 << (ADC_W - 1)) - 1;
  localparam integer CODE_MIN = -(1 << (ADC_W - 1));

  // --------------------------------------------------------------------------
  // Gain word history
  // --------------------------------------------------------------------------
  // gain_history[j] holds the word of j cycles ago, entry 0 the current cycle.
  logic   [CHAINS*GAIN_W-1:0] gain_history [GAIN_LAT+1];
  longint                     clip_count   [CHAINS];
  longint                     sample_count = 0;
  int                         applied_gain [CHAINS];

  initial begin
    foreach (gain_history[j]) gain_history[j] = {CHAINS{GAIN_W'(GAIN_REF)}};
    foreach (clip_count[c]) clip_count[c] = 0;
    foreach (applied_gain[c]) applied_gain[c] = GAIN_REF;
    adc_i     = '0;
    adc_q     = '0;
    adc_cycle = -1;
  end

  function automatic void clear_clips();
    foreach (clip_count[c]) clip_count[c] = 0;
  endfunction

  function automatic int quantize(real value, real scale, int chain);
    real level;
    level = $floor(value * scale + 0.5);
    if (level > CODE_MAX || level < CODE_MIN) clip_count[chain]++;
    if (level > CODE_MAX) return CODE_MAX;
    if (level < CODE_MIN) return CODE_MIN;
    return int'(level);
  endfunction

  // --------------------------------------------------------------------------
  // Conversion
  // --------------------------------------------------------------------------
  // The word seen during cycle c steps the samples of cycle c + GAIN_LAT.
  always @(posedge clk) begin
    logic [CHAINS*GAIN_W-1:0] word;
    real                      scale;
    int                       gain;

    gain_history[0] = afe_gain;
    word = gain_history[GAIN_LAT-1];
    for (int j = GAIN_LAT; j > 0; j--) gain_history[j] = gain_history[j-1];

    for (int c = 0; c < CHAINS; c++) begin
      gain = int'(word[c*GAIN_W+:GAIN_W]);
      applied_gain[c] = gain;
      scale = 10.0 ** (STEP_DB * real'(gain - GAIN_REF) / 20.0);
      for (int k = 0; k < LANES; k++) begin
        adc_i[(c*LANES+k)*ADC_W+:ADC_W] <= ADC_W'(quantize(ana_i[c][k], scale, c));
        adc_q[(c*LANES+k)*ADC_W+:ADC_W] <= ADC_W'(quantize(ana_q[c][k], scale, c));
      end
    end
    sample_count += LANES;
    adc_cycle <= ana_cycle;
  end

endmodule
