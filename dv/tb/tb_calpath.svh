// =============================================================================
// tb_calpath.svh : calibration DAC, path and injection switch
// =============================================================================

class tb_calpath;
  real gain;  // path gain common to all sub-ADCs
  real delay;  // pure path delay, samples
  real tau;  // first-order lag of the switch, samples (0 is ideal)
  real settle;  // time from switch closure to the sampling instant, samples
  int  lead;  // clocks from strobe to the port cycle of the sampled block

  function new();
    gain   = 1.0;
    delay  = 0.0;
    tau    = 0.0;
    settle = 32.0;
    lead   = 0;
  endfunction

  function real omega(bit [31:0] freq);
    return 2.0 * PI * real'(freq) / TWO_POW_32;
  endfunction

  // Steady-state tone at the sub-ADC input, as amp*cos(w*t + ph) in absolute
  // sample time, for the strobe of lane l with NCO phase P(c) + l*F at the
  // ideal instant n
  function void tone(longint n, bit [31:0] lane_phase, bit [31:0] freq, int ref_amp,
                     output real amp, output real w, output real ph);
    w   = omega(freq);
    amp = gain * real'(ref_amp) / 2048.0 / $sqrt(1.0 + (w * tau) * (w * tau));
    ph  = 2.0 * PI * real'(lane_phase) / TWO_POW_32 - w * delay - $atan(w * tau) - w * real'(n);
  endfunction

  // Remainder of the switch transient at the sampling instant, given the node
  // voltage at closure
  function real transient(real node, longint n, real amp, real w, real ph);
    real closure = real'(n) - settle;
    if (tau <= 0.0) return 0.0;
    return (node - amp * $cos(w * closure + ph)) * $exp(-settle / tau);
  endfunction

  // Trims that match this path at a reference frequency
  function bit [31:0] trim_phase(bit [31:0] freq);
    real w = omega(freq);
    real turns = -(w * delay + $atan(w * tau)) / (2.0 * PI);
    longint word;
    turns = turns - $floor(turns);
    word  = longint'($floor(turns * TWO_POW_32 + 0.5));
    return word[31:0];
  endfunction

  function bit [31:0] trim_amp(bit [31:0] freq, int ref_amp);
    real w = omega(freq);
    real amp = gain * real'(ref_amp) / 2048.0 / $sqrt(1.0 + (w * tau) * (w * tau));
    return 32'($rtoi($floor(amp * 65536.0 + 0.5)));
  endfunction
endclass
