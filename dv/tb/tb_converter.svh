// =============================================================================
// tb_converter.svh : sixteen sub-ADCs with mismatch and quantization
// =============================================================================

class tb_converter;

  // ---------------------------------------------------------------------------
  // Mismatch of each sub-ADC
  // ---------------------------------------------------------------------------
  real alpha[LANES];
  real beta[LANES];
  real phi[LANES];
  real alpha_drift[LANES];  // change per sample period
  real beta_drift[LANES];
  real phi_drift[LANES];
  longint drift_origin;  // sample index where the drift starts
  bit bandwidth;  // 0 timing skew, 1 first-order bandwidth
  int lane_early[LANES];  // clocks a lane reaches the port ahead of the latest

  // ---------------------------------------------------------------------------
  // Input signal: tones, each live over a window of sample indices
  // ---------------------------------------------------------------------------
  real tone_amp[$];
  real tone_freq[$];  // rad per sample
  real tone_phase[$];
  longint tone_from[$];
  longint tone_until[$];

  // Clipping bursts scale the input over [start, end)
  longint burst_start[$];
  longint burst_end[$];
  real burst_gain[$];

  // Thermal noise at the sub-ADC input, full-scale rms
  real noise_rms;
  tb_rng noise_rng;

  function new();
    clear_mismatch();
    bandwidth    = 0;
    drift_origin = 0;
    noise_rms    = 0.0;
    noise_rng    = new(0);
    foreach (lane_early[k]) lane_early[k] = 0;
  endfunction

  function void clear_mismatch();
    foreach (alpha[k]) begin
      alpha[k]       = 0.0;
      beta[k]        = 0.0;
      phi[k]         = 0.0;
      alpha_drift[k] = 0.0;
      beta_drift[k]  = 0.0;
      phi_drift[k]   = 0.0;
    end
  endfunction

  // Vectors of the four-channel example, repeated around the sixteen lanes
  function void paper_vectors();
    real a4[4] = '{-0.03, 0.05, -0.08, -0.02};
    real b4[4] = '{0.05, -0.04, 0.02, -0.09};
    real p4[4] = '{0.01, -0.05, 0.04, -0.03};
    clear_mismatch();
    foreach (alpha[k]) begin
      alpha[k] = a4[k%4];
      beta[k]  = b4[k%4];
      phi[k]   = p4[k%4];
    end
  endfunction

  function void random_mismatch(tb_rng rng, real limit);
    clear_mismatch();
    foreach (alpha[k]) begin
      alpha[k] = rng.range(-limit, limit);
      beta[k]  = rng.range(-limit, limit);
      phi[k]   = rng.range(-limit, limit);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Input signal builders
  // ---------------------------------------------------------------------------
  function void clear_input();
    tone_amp.delete();
    tone_freq.delete();
    tone_phase.delete();
    tone_from.delete();
    tone_until.delete();
    burst_start.delete();
    burst_end.delete();
    burst_gain.delete();
  endfunction

  function void add_tone(real amp, real freq, real phase, longint from = -1, longint stop = -1);
    tone_amp.push_back(amp);
    tone_freq.push_back(freq);
    tone_phase.push_back(phase);
    tone_from.push_back(from);
    tone_until.push_back(stop);
  endfunction

  // Ten tones at 2*i*pi/25, each scaled so that the peak is `peak`
  function void multitone(real peak);
    for (int i = 1; i <= 10; i++) add_tone(peak / 10.0, 2.0 * i * PI / 25.0, 0.0);
  endfunction

  // Band-limited noise as many tones of random frequency and phase
  function void noise(tb_rng rng, real rms, int count, real band);
    real amp = rms * $sqrt(2.0 / count);
    for (int i = 0; i < count; i++)
    add_tone(amp, rng.range(0.01 * PI, band * PI), rng.range(0.0, 2.0 * PI));
  endfunction

  function void add_burst(longint start, longint length, real gain);
    burst_start.push_back(start);
    burst_end.push_back(start + length);
    burst_gain.push_back(gain);
  endfunction

  // ---------------------------------------------------------------------------
  // Evaluation
  // ---------------------------------------------------------------------------
  function bit tone_live(int i, longint n);
    if (tone_from[i] >= 0 && n < tone_from[i]) return 0;
    if (tone_until[i] >= 0 && n >= tone_until[i]) return 0;
    return 1;
  endfunction

  function real burst_scale(longint n);
    real scale = 1.0;
    foreach (burst_start[i])
    if (n >= burst_start[i] && n < burst_end[i]) scale = scale * burst_gain[i];
    return scale;
  endfunction

  // A live tone above the signal band of 0.8 pi
  function bit out_of_band(longint n);
    foreach (tone_amp[i]) if (tone_live(i, n) && tone_freq[i] > 0.8 * PI) return 1;
    return 0;
  endfunction

  function bit in_burst(longint n);
    foreach (burst_start[i]) if (n >= burst_start[i] && n < burst_end[i]) return 1;
    return 0;
  endfunction

  // Ideal input x(nT) in full-scale units
  function real ideal(longint n);
    real sum = 0.0;
    foreach (tone_amp[i])
    if (tone_live(i, n)) sum += tone_amp[i] * $cos(tone_freq[i] * real'(n) + tone_phase[i]);
    return sum * burst_scale(n);
  endfunction

  // Input at a real instant (used for the node voltage at switch closure)
  function real input_at(real t, longint n);
    real sum = 0.0;
    foreach (tone_amp[i])
    if (tone_live(i, n)) sum += tone_amp[i] * $cos(tone_freq[i] * t + tone_phase[i]);
    return sum * burst_scale(n);
  endfunction

  function void lane_params(int k, longint n, output real a, output real b, output real p);
    real age = real'(n - drift_origin);
    if (age < 0.0) age = 0.0;
    a = alpha[k] + alpha_drift[k] * age;
    b = beta[k] + beta_drift[k] * age;
    p = phi[k] + phi_drift[k] * age;
  endfunction

  // First-order bandwidth mismatch of the method paper, section VI-B,
  // equation 45 with M = 16 sub-ADCs
  function void bw_response(real w, real p, output real re, output real im);
    real a, e, pole_re, pole_im, num_re, num_im, den_re, den_im, t_re, t_im, q;
    a       = (1.0 + p) * PI;
    e       = $exp(-a);
    q       = 1.0 + (w / a) * (w / a);
    pole_re = 1.0 / q;
    pole_im = -(w / a) / q;
    num_re  = 1.0 - e * $cos(w);
    num_im  = e * $sin(w);
    den_re  = 1.0 - e * $cos(16.0 * w);
    den_im  = e * $sin(16.0 * w);
    q       = den_re * den_re + den_im * den_im;
    t_re    = (num_re * den_re + num_im * den_im) / q;
    t_im    = (num_im * den_re - num_re * den_im) / q;
    re      = pole_re * t_re - pole_im * t_im;
    im      = pole_re * t_im + pole_im * t_re;
  endfunction

  // Sub-ADC response to amp*cos(w*t + ph), sampled at instant n, before
  // offset and gain
  function real tone_response(longint n, real p, real amp, real w, real ph);
    real re, im;
    if (!bandwidth) return amp * $cos(w * (real'(n) - p) + ph);
    bw_response(w, p, re, im);
    return amp * (re * $cos(w * real'(n) + ph) - im * $sin(w * real'(n) + ph));
  endfunction

  function real input_response(longint n, real p);
    real sum = 0.0;
    foreach (tone_amp[i])
    if (tone_live(i, n)) sum += tone_response(n, p, tone_amp[i], tone_freq[i], tone_phase[i]);
    return sum * burst_scale(n);
  endfunction

  // ---------------------------------------------------------------------------
  // Thermal noise and quantization
  // ---------------------------------------------------------------------------
  function void thermal_noise(real rms, longint unsigned seed);
    noise_rms = rms;
    noise_rng = new(seed);
  endfunction

  // Unit normal draw, Box-Muller
  function real gaussian(tb_rng rng);
    real radius = $sqrt(-2.0 * $ln(1.0 - rng.uniform()));
    return radius * $cos(2.0 * PI * rng.uniform());
  endfunction

  // Code of every plant sample, reserved ones included
  function void quantize(real v, output logic [ADC_W-1:0] code, output logic ovr);
    real noisy = v;
    if (noise_rms > 0.0) noisy += noise_rms * gaussian(noise_rng);
    code_of(noisy, code, ovr);
  endfunction

  // Ideal converter on the input over samples [0, count), without and with
  // noise of the given rms from its own generator, so the plant's draws are
  // left alone
  function void ideal_sndr(longint count, real rms, longint unsigned seed, output real clean_db,
                           output real noisy_db, output real drawn_rms);
    tb_rng rng = new(seed);
    real power = 0.0;
    real clean_error = 0.0;
    real noisy_error = 0.0;
    real drawn = 0.0;
    logic [ADC_W-1:0] code;
    logic ovr;
    for (longint n = 0; n < count; n++) begin
      real x = ideal(n);
      real z = rms * gaussian(rng);
      power += x * x;
      drawn += z * z;
      code_of(x, code, ovr);
      clean_error += (real'($signed(code)) / 2048.0 - x) ** 2;
      code_of(x + z, code, ovr);
      noisy_error += (real'($signed(code)) / 2048.0 - x) ** 2;
    end
    clean_db  = 10.0 * $log10(power / clean_error);
    noisy_db  = 10.0 * $log10(power / noisy_error);
    drawn_rms = $sqrt(drawn / real'(count));
  endfunction

  // 12-bit code with over-range
  function void code_of(real v, output logic [ADC_W-1:0] code, output logic ovr);
    real scaled = $floor(v * 2048.0 + 0.5);
    ovr = 0;
    if (scaled > 2047.0) begin
      scaled = 2047.0;
      ovr    = 1;
    end
    if (scaled < -2048.0) begin
      scaled = -2048.0;
      ovr    = 1;
    end
    code = ADC_W'($rtoi(scaled));
  endfunction
endclass
