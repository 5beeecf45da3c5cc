// =============================================================================
// tb_shadow.svh : register values the testbench must track
// =============================================================================

class tb_shadow;
  bit [31:0] value[bit [11:0]];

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
  endfunction

  function bit read_write(bit [11:0] addr);
    return value.exists(addr);
  endfunction

  // 0 or 1 where the specification fixes PSLVERR, 2 where it leaves it open
  function int expected_slverr(bit write, bit [11:0] addr, bit [31:0] data);
    bit [11:0] a = {addr[11:2], 2'b00};
    bit ro = (a == REG_ID) || (a == REG_STATUS) || (a == REG_FIFO_LEVEL) || (a == REG_LATENCY)
             || (a == REG_OVR_STATUS) || (a >= REG_CNT_REJ_OVR && a <= REG_CNT_COMMIT)
             || (a >= REG_LIVE_BASE && a < 12'h600 && a[3:2] != 2'b11)
             || (a >= REG_BANK_A_BASE && a < 12'h600);
    bit mapped = ro || read_write(a) || a == REG_CMD || a == REG_IRQ_STATUS;
    bit pad = (a >= REG_STAGE_BASE && a < REG_BANK_A_BASE && a[3:2] == 2'b11);
    if (pad) return 2;
    if (!mapped) return 1;
    if (write && ro) return 1;
    if (write && a == REG_MSIGMA) return (data > 63 || data < 7 || data[0] == 0) ? 1 : 0;
    if (!write && a == REG_CMD) return 2;
    return 0;
  endfunction

  // A write the block accepts, applied from the next cycle
  function void write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb);
    bit [11:0] a = {addr[11:2], 2'b00};
    bit [31:0] merged;
    if (!read_write(a)) return;
    if (expected_slverr(1, a, data) != 0) return;
    merged = value[a];
    for (int i = 0; i < 4; i++) if (strb[i]) merged[8*i+:8] = data[8*i+:8];
    value[a] = merged;
  endfunction

  function bit [31:0] get(bit [11:0] addr);
    return value[addr];
  endfunction
endclass
