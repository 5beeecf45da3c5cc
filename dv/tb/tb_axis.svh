// =============================================================================
// tb_axis.svh : AXI4-Stream sink with TREADY patterns
// =============================================================================

class tb_axis_sink;
  typedef enum int {
    READY_ALWAYS,
    READY_RANDOM,
    READY_DIPS
  } pattern_e;

  pattern_e pattern;
  int       percent;  // READY_RANDOM: chance of ready, percent
  int       dip_period;  // READY_DIPS: one low cycle every period
  longint   hold_start                                            [$];
  longint   hold_end                                              [$];
  tb_rng    rng;

  function new(tb_rng rng);
    this.rng   = rng;
    pattern    = READY_ALWAYS;
    percent    = 70;
    dip_period = 37;
  endfunction

  // TREADY low for `length` cycles from `start`
  function void hold(longint start, int length);
    hold_start.push_back(start);
    hold_end.push_back(start + length);
  endfunction

  function bit ready(longint cycle);
    foreach (hold_start[i]) if (cycle >= hold_start[i] && cycle < hold_end[i]) return 0;
    case (pattern)
      READY_RANDOM: return rng.below(100) < percent;
      READY_DIPS:   return (cycle % dip_period) != dip_period - 1;
      default:      return 1;
    endcase
  endfunction
endclass
