// ============================================================================
// nvu_channel_model.sv : two-antenna multipath channel with offset and noise
// ============================================================================

module nvu_channel_model #(
    parameter integer LANES    = 8,
    parameter integer ANTENNAS = 2,
    parameter integer PATHS    = 8,
    parameter integer HISTORY  = 8192
) (
    input  logic                 clk,
    input  logic                 enable,
    input  logic [2*LANES-1:0]   tx_pulse,
    output real                  ana_i      [ANTENNAS][LANES],
    output real                  ana_q      [ANTENNAS][LANES],
    output longint               ana_cycle
);

  localparam real    PI     = 3.14159265358979323846;
  localparam real    BETA   = 0.5;
  localparam integer SPAN   = 8;
  localparam longint GOLDEN = 64'h9E3779B97F4A7C15;
  localparam longint MIX1   = 64'hBF58476D1CE4E5B9;
  localparam longint MIX2   = 64'h94D049BB133111EB;

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------
  int          path_count    = 1;
  real         path_delay    [PATHS];
  real         path_gain_i   [PATHS];
  real         path_gain_q   [PATHS];
  real         antenna_phase [ANTENNAS];
  real         antenna_delay [ANTENNAS];
  real         ppm           = 0.0;
  real         carrier_ratio = 13.0;
  longint      latency       = 128;
  real         hw_delay      = 0.0;
  longint      reference     = 0;
  real         sigma         = 0.0;
  longint      sigma_start   = -1;
  real         sigma_level   = 0.0;
  longint      seed          = 1;
  longint      spike_sample  = -1;
  real         spike_level   = 0.0;

  // Synthetic preamble source
  bit          synth_on      = 1'b0;
  longint      synth_start   = 0;
  int          synth_code    [128];
  int          synth_sfd     [16];
  int          synth_lc      = 31;
  int          synth_spread  = 4;
  int          synth_psr     = 64;
  int          synth_sfd_len = 8;

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------
  byte         history       [HISTORY];
  longint      cycle         = -1;
  longint      newest        = -1;
  longint      pulse_count   = 0;

  initial begin
    foreach (path_delay[p]) begin
      path_delay[p]  = 0.0;
      path_gain_i[p] = (p == 0) ? 1.0 : 0.0;
      path_gain_q[p] = 0.0;
    end
    foreach (antenna_phase[a]) begin
      antenna_phase[a] = 0.0;
      antenna_delay[a] = 0.0;
    end
    foreach (history[m]) history[m] = 0;
    foreach (synth_code[i]) synth_code[i] = 0;
    foreach (synth_sfd[i]) synth_sfd[i] = 0;
    foreach (ana_i[a, k]) begin
      ana_i[a][k] = 0.0;
      ana_q[a][k] = 0.0;
    end
    ana_cycle = -1;
  end

  // --------------------------------------------------------------------------
  // Configuration tasks
  // --------------------------------------------------------------------------
  function automatic void set_path(int index, real delay, real gain_i, real gain_q);
    if (index >= PATHS) $fatal(1, "channel: path %0d out of range", index);
    path_delay[index]  = delay;
    path_gain_i[index] = gain_i;
    path_gain_q[index] = gain_q;
    if (index >= path_count) path_count = index + 1;
  endfunction

  function automatic void set_paths(int count);
    path_count = count;
  endfunction

  function automatic void set_offset(real offset_ppm, longint drift_reference);
    ppm       = offset_ppm;
    reference = drift_reference;
  endfunction

  // TX DAC-to-antenna plus RX antenna-to-ADC delay of the link, in samples
  // A plane wave from angle theta off broadside reaches antenna a later by
  // a d sin(theta) / c for half-wavelength spacing d. Phase and delay both
  // follow from that path difference at the carrier.
  function automatic void set_arrival(real phase0, real theta);
    for (int a = 0; a < ANTENNAS; a++) begin
      antenna_delay[a] = real'(a) * $sin(theta) / (2.0 * carrier_ratio);
      antenna_phase[a] = phase0 - 2.0 * PI * carrier_ratio * antenna_delay[a];
    end
  endfunction

  function automatic void set_hw_delay(real samples);
    hw_delay = samples;
  endfunction

  function automatic void set_noise(real level, longint noise_seed);
    sigma = level;
    seed  = noise_seed;
  endfunction

  function automatic void set_noise_step(longint start_sample, real level);
    sigma_start = start_sample;
    sigma_level = level;
  endfunction

  // One output sample of antenna 0 gets level added to I
  function automatic void set_spike(longint sample, real level);
    spike_sample = sample;
    spike_level  = level;
  endfunction

  // Code words use the CODE and SFD_TABLE register packing.
  function automatic void set_preamble(logic [255:0] code_words, int code_len, int spread,
                                       int psr, logic [31:0] sfd_words, int sfd_len,
                                       longint start_sample);
    for (int i = 0; i < 128; i++) synth_code[i] = ternary(code_words[2*i+:2]);
    for (int j = 0; j < 16; j++) synth_sfd[j] = ternary(sfd_words[2*j+:2]);
    synth_lc      = code_len;
    synth_spread  = spread;
    synth_psr     = psr;
    synth_sfd_len = sfd_len;
    synth_start   = start_sample;
    synth_on      = 1'b1;
  endfunction

  function automatic void stop_preamble();
    synth_on = 1'b0;
  endfunction

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  function automatic int ternary(logic [1:0] code);
    case (code)
      2'b01:   return 1;
      2'b11:   return -1;
      default: return 0;
    endcase
  endfunction

  function automatic real pulse_shape(real t);
    real sinc;
    real denominator;
    if (t >= SPAN || t <= -SPAN) return 0.0;
    if (t == 0.0) return 1.0;
    denominator = 1.0 - (2.0 * BETA * t) * (2.0 * BETA * t);
    sinc = $sin(PI * t) / (PI * t);
    if (denominator < 1e-9 && denominator > -1e-9) return 0.0;
    return sinc * $cos(PI * BETA * t) / denominator;
  endfunction

  function automatic longint unsigned splitmix(longint unsigned index);
    longint unsigned z;
    z = seed + (index + 1) * GOLDEN;
    z = (z ^ (z >> 30)) * MIX1;
    z = (z ^ (z >> 27)) * MIX2;
    return z ^ (z >> 31);
  endfunction

  function automatic real uniform(longint unsigned word);
    return (real'(word >> 11) + 0.5) * (2.0 ** -53);
  endfunction

  function automatic int synth_value(longint m);
    longint offset;
    longint symbol;
    longint position;
    int     factor;
    int     length;
    if (!synth_on || m < synth_start) return 0;
    length   = synth_lc * synth_spread;
    offset   = m - synth_start;
    symbol   = offset / length;
    position = offset % length;
    if (position % synth_spread != 0) return 0;
    if (symbol < synth_psr) factor = 1;
    else if (symbol < synth_psr + synth_sfd_len) factor = synth_sfd[symbol-synth_psr];
    else return 0;
    return factor * synth_code[position/synth_spread];
  endfunction

  function automatic int stored(longint m);
    if (m < 0) return 0;
    if (m > newest) $fatal(1, "channel: sample %0d needed before it arrived, raise latency", m);
    if (m <= newest - HISTORY) $fatal(1, "channel: sample %0d left the history", m);
    return history[int'(m%HISTORY)];
  endfunction

  // --------------------------------------------------------------------------
  // Input and rendering, one cycle per edge
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    real    rate;
    real    origin;
    real    rotation;
    real    clean_i;
    real    clean_q;
    real    centre;
    real    shape;
    real    level;
    real    radius;
    real    angle;
    longint n;
    longint first;
    longint last;
    longint pair;
    int     x;

    if (enable || cycle >= 0) begin
      cycle <= cycle + 1;

      // input lanes of this cycle
      for (int k = 0; k < LANES; k++) begin
        longint m;
        m = 8 * (cycle + 1) + k;
        x = ternary(tx_pulse[2*k+:2]) + synth_value(m);
        history[int'(m%HISTORY)] = byte'(x);
        if (x != 0) pulse_count++;
      end
      newest = 8 * (cycle + 1) + LANES - 1;

      // output lanes of this cycle, one clean sum per antenna delay
      rate   = 1.0 / (1.0 + ppm * 1e-6);
      origin = real'(latency + reference);
      for (int k = 0; k < LANES; k++) begin
        n = 8 * (cycle + 1) + k;
        level = (sigma_start >= 0 && n >= sigma_start) ? sigma_level : sigma;
        rotation = 2.0 * PI * ppm * 1e-6 * carrier_ratio * (real'(n) - origin);
        for (int a = 0; a < ANTENNAS; a++) begin
          if (a == 0 || antenna_delay[a] != antenna_delay[a-1]) begin
            clean_i = 0.0;
            clean_q = 0.0;
            for (int p = 0; p < path_count; p++) begin
              real base;
              base  = (real'(n) - origin - path_delay[p] - hw_delay - antenna_delay[a]) / rate
                      + real'(reference);
              first = longint'($ceil(base - SPAN / rate));
              last  = longint'($floor(base + SPAN / rate));
              for (longint m = first; m <= last; m++) begin
                x = stored(m);
                if (x != 0) begin
                  centre  = origin + real'(m - reference) * rate + path_delay[p] + hw_delay
                            + antenna_delay[a];
                  shape   = pulse_shape(real'(n) - centre) * x;
                  clean_i += path_gain_i[p] * shape;
                  clean_q += path_gain_q[p] * shape;
                end
              end
            end
          end
          angle = rotation + antenna_phase[a];
          pair  = (cycle + 1) * 16 + a * 8 + k;
          radius = $sqrt(-2.0 * $ln(uniform(splitmix(2 * pair))));
          ana_i[a][k] <= clean_i * $cos(angle) - clean_q * $sin(angle)
              + level * radius * $cos(2.0 * PI * uniform(splitmix(2 * pair + 1)))
              + ((a == 0 && n == spike_sample) ? spike_level : 0.0);
          ana_q[a][k] <= clean_i * $sin(angle) + clean_q * $cos(angle)
              + level * radius * $sin(2.0 * PI * uniform(splitmix(2 * pair + 1)));
        end
      end
      ana_cycle <= cycle + 1;
    end
  end

endmodule
