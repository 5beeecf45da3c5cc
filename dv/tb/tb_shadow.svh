// =============================================================================
// tb_shadow.svh : register values the testbench must track
// =============================================================================

class tb_shadow;
  bit [31:0] value[bit [11:0]];
  bit [31:0] previous[bit [11:0]];  // values of the cycle before, for the inject timeline

  function new();
    reset();
  endfunction

  function void reset();
    value.delete();
    value[REG_CTRL]            = 32'h0000_0168;
    value[REG_MSIGMA]          = 32'h0000_0007;
    value[REG_LEAD]            = 32'h0000_0000;
    value[REG_LANE_DELAY]      = 32'h0000_0000;
    value[REG_MU]              = 32'h0001_0000;
    value[REG_ZETA]            = 32'h0000_0432;
    value[REG_REF_FREQ]        = 32'h0980_0000;
    value[REG_REF_AMP]         = 32'h0000_0400;
    value[REG_TRIM_PHASE]      = 32'h0000_0000;
    value[REG_TRIM_AMP]        = 32'h0000_8000;
    value[REG_COMMIT_INTERVAL] = 32'h0000_0400;
    value[REG_IRQ_ENABLE]      = 32'h0000_0000;
    value[REG_GUARD_CTRL]      = 32'h0000_0002;
    for (int a = 'h050; a <= 'h06C; a += 4) value[12'(a)] = 0;
    for (int k = 0; k < LANES; k++)
    for (int f = 0; f < 3; f++) value[REG_STAGE_BASE+12'(16*k+4*f)] = 0;
    previous = value;
  endfunction

  function bit read_write(bit [11:0] addr);
    return value.exists(addr);
  endfunction

  function bit [31:0] merge(bit [11:0] a, bit [31:0] data, bit [3:0] strb);
    bit [31:0] merged = value.exists(a) ? value[a] : 0;
    for (int i = 0; i < 4; i++) if (strb[i]) merged[8*i+:8] = data[8*i+:8];
    return merged;
  endfunction

  // 0 or 1 as the specification fixes PSLVERR. The word at +C of STAGE and
  // LIVE is unmapped. The MSIGMA, MU and TRIM_AMP limits take the whole
  // word after the strobes.
  function int expected_slverr(bit write, bit [11:0] addr, bit [31:0] data, bit [3:0] strb);
    bit [11:0] a = {addr[11:2], 2'b00};
    bit [31:0] merged;
    bit ro = (a == REG_ID) || (a == REG_STATUS) || (a == REG_FIFO_LEVEL) || (a == REG_LATENCY)
             || (a == REG_OVR_STATUS) || (a >= REG_CNT_REJ_OVR && a <= REG_CNT_COMMIT)
             || (a >= REG_RESIDUAL && a <= REG_OOB_POWER)
             || (a >= REG_LIVE_BASE && a < 12'h600 && a[3:2] != 2'b11)
             || (a >= REG_BANK_A_BASE && a < 12'h600);
    bit mapped = ro || read_write(a) || a == REG_CMD || a == REG_IRQ_STATUS;
    if (!mapped) return 1;
    if (write && ro) return 1;
    merged = merge(a, data, strb);
    if (write && a == REG_MSIGMA) return (merged > 63 || merged < 7 || merged[0] == 0) ? 1 : 0;
    if (write && a == REG_MU) return merged > MU_WRITE_LIMIT ? 1 : 0;
    if (write && a == REG_TRIM_AMP) return merged > TRIM_AMP_WRITE_LIMIT ? 1 : 0;
    return 0;
  endfunction

  // A write the block accepts, applied from the next cycle
  function void write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb);
    bit [11:0] a = {addr[11:2], 2'b00};
    if (!read_write(a)) return;
    if (expected_slverr(1, a, data, strb) != 0) return;
    value[a] = merge(a, data, strb);
  endfunction

  // End of a cycle, before its write: the inject timeline of the next cycle
  // runs on this cycle's values
  function void hold();
    previous = value;
  endfunction

  function bit [31:0] get(bit [11:0] addr);
    return value[addr];
  endfunction

  // MSIGMA, LEAD, REF_FREQ, REF_AMP, TRIM_PHASE and the off mode in force on
  // the inject timeline
  function bit [31:0] get_inject(bit [11:0] addr);
    return previous[addr];
  endfunction
endclass
