// =============================================================================
// tb_scoreboard.svh : output stream reference and per-beat checks
// =============================================================================

// One aligned input block as the testbench produced it
class tb_block;
  longint             cycle;
  bit                 valid;
  bit     [LANES-1:0] ovr;
  bit     [LANES-1:0] reserved;
  int                 iter;
  bit                 model;
  bit                 event_hit;
  bit                 expect_reject;
  real                ideal         [LANES];
endclass

class tb_entry;
  tb_block block;
  bit      overflow;
endclass

// Reference of the output FIFO built from the interface specification,
// section 5: it predicts TVALID in every cycle, which beat is offered, the
// overflow flag and the number of dropped and discarded beats.
class tb_scoreboard;
  tb_block         pending         [$];  // ingested valid blocks waiting for their arrival
  tb_entry         held            [$];  // beats held, the first is offered
  bit              flag_next;
  longint          dropped;
  longint          dropped_total;
  longint          last_drop_cycle;
  longint          ingested;
  longint          accepted;
  longint          latency_checked;
  int              latency;

  // stability of an offered beat
  bit              stall;
  bit      [255:0] stall_data;
  bit      [ 39:0] stall_user;

  // accuracy over accepted beats
  longint          sndr_from;
  real             signal_power;
  real             error_power;
  longint          sndr_samples;
  real             worst_error;

  // window-invalid bookkeeping
  longint          invalid_cycles  [$];
  longint          reset_end;

  function new();
    latency         = LAT_TOTAL;
    dropped_total   = 0;
    sndr_from       = -1;
    signal_power    = 0.0;
    error_power     = 0.0;
    sndr_samples    = 0;
    worst_error     = 0.0;
    ingested        = 0;
    accepted        = 0;
    latency_checked = 0;
    clear(0);
  endfunction

  // Reset: blocks in flight never produce beats
  function void clear(longint reset_end);
    pending.delete();
    held.delete();
    invalid_cycles.delete();
    flag_next       = 0;
    dropped         = 0;
    last_drop_cycle = -1000;
    stall           = 0;
    this.reset_end  = reset_end;
  endfunction

  function void counters_cleared();
    dropped = 0;
  endfunction

  function void ingest(tb_block block);
    if (block.valid) begin
      pending.push_back(block);
      ingested++;
    end else invalid_cycles.push_back(block.cycle);
    while (invalid_cycles.size() != 0 && invalid_cycles[0] < oldest_open(block.cycle) - 32)
    void'(invalid_cycles.pop_front());
  endfunction

  // Oldest block whose beat can still be checked, because a held beat may
  // wait far longer than the latency for TREADY
  function longint oldest_open(longint cycle);
    if (held.size() != 0) return held[0].block.cycle;
    if (pending.size() != 0) return pending[0].cycle;
    return cycle;
  endfunction

  function bit invalid_near(longint cycle, int back, int ahead);
    if (cycle - reset_end < back) return 1;
    foreach (invalid_cycles[i])
    if (invalid_cycles[i] >= cycle - back && invalid_cycles[i] <= cycle + ahead) return 1;
    return 0;
  endfunction

  // A block's beat enters the FIFO at the end of cycle t + LATENCY - 1 and is
  // offered from the next cycle, so an empty FIFO gives the fixed latency and
  // a discard returns the stream to it. Returns the accepted entry, or null.
  function tb_entry step(longint cycle, bit discard, bit tvalid, bit tready, bit [255:0] tdata,
                         bit [39:0] tuser, ref string errors[$]);
    tb_entry offered = null;
    tb_entry result = null;
    tb_block arrival = null;
    int level = held.size();
    bit accept;

    if (pending.size() != 0 && pending[0].cycle + latency - 1 == cycle)
      arrival = pending.pop_front();
    else if (pending.size() != 0 && pending[0].cycle + latency - 1 < cycle)
      errors.push_back("internal: missed arrival");

    if (level != 0) offered = held[0];

    // handshake rules
    if (stall) begin
      if (!tvalid) errors.push_back("TVALID dropped before the beat was accepted");
      else if (tdata != stall_data || tuser != stall_user)
        errors.push_back("TDATA or TUSER changed while the beat waited for TREADY");
    end
    if (tvalid != (offered != null)) begin
      if (tvalid)
        errors.push_back(
            "beat offered with no block due (latency or count differs from the specification)");
      else if (offered.block.cycle + latency == cycle)
        errors.push_back(
            $sformatf(
            "no beat for the block of cycle %0d at latency %0d", offered.block.cycle, latency));
      else errors.push_back("TVALID low while beats are held");
    end
    if (offered != null && tvalid && offered.block.cycle + latency == cycle) latency_checked++;

    accept = tvalid && tready && offered != null;
    stall = tvalid && !tready;
    stall_data = tdata;
    stall_user = tuser;
    if (accept) begin
      result = offered;
      accepted++;
    end

    if (arrival != null && level >= FIFO_DEPTH && !accept) begin
      // overflow: the arrival and every held beat but the offered one
      dropped += level;
      dropped_total += level;
      last_drop_cycle = cycle;
      flag_next = 1;
      while (held.size() > 1) void'(held.pop_back());
    end else begin
      if (discard && level > 1) begin
        dropped += level - 1;
        dropped_total += level - 1;
        last_drop_cycle = cycle;
        flag_next = 1;
        while (held.size() > 1) void'(held.pop_back());
      end
      if (accept) void'(held.pop_front());
      if (arrival != null) begin
        tb_entry entry = new();
        entry.block    = arrival;
        entry.overflow = flag_next;
        flag_next      = 0;
        held.push_back(entry);
      end
    end
    return result;
  endfunction

  // Checks of one accepted beat against the block it came from
  function void check_beat(tb_entry entry, bit [255:0] tdata, bit [39:0] tuser,
                           ref string errors[$]);
    tb_block block = entry.block;
    bit winv = tuser[TUSER_WINV];
    if (tuser[TUSER_RECON_LSB+:LANES] != block.reserved)
      errors.push_back($sformatf(
                       "block %0d: reconstructed flags %h, strobed lanes %h",
                       block.cycle,
                       tuser[TUSER_RECON_LSB+:LANES],
                       block.reserved
                       ));
    if ((tuser[TUSER_CLIP_LSB+:LANES] & block.ovr) != block.ovr)
      errors.push_back($sformatf(
                       "block %0d: clipped flags %h miss over-range lanes %h",
                       block.cycle,
                       tuser[TUSER_CLIP_LSB+:LANES],
                       block.ovr
                       ));
    if (tuser[TUSER_OVERFLOW] != entry.overflow)
      errors.push_back($sformatf(
                       "block %0d: overflow flag %0d, expected %0d",
                       block.cycle,
                       tuser[TUSER_OVERFLOW],
                       entry.overflow
                       ));
    if (tuser[39:38] != 0) errors.push_back("TUSER bits 39:38 not zero");
    if (block.expect_reject && !tuser[TUSER_EVT_LSB+EVT_REJECT])
      errors.push_back($sformatf(
                       "block %0d: a reserved sample was spoiled, reject flag clear", block.cycle));
    if (block.iter > 0 && winv == 0 && invalid_near(block.cycle, 3, 2))
      errors.push_back($sformatf(
                       "block %0d: window reaches an invalid block, flag clear", block.cycle));
    if (winv == 1 && !invalid_near(block.cycle, 24, 24))
      errors.push_back($sformatf(
                       "block %0d: window-invalid flag with no invalid block near", block.cycle));

    if (sndr_from >= 0 && block.cycle >= sndr_from && !winv && !block.event_hit) begin
      for (int k = 0; k < LANES; k++) begin
        real out = real'($signed(tdata[16*k+:16])) / 32768.0;
        real err = out - block.ideal[k];
        signal_power += block.ideal[k] * block.ideal[k];
        error_power += err * err;
        if ((err < 0 ? -err : err) > worst_error) worst_error = (err < 0 ? -err : err);
      end
      sndr_samples += LANES;
    end
  endfunction

  function real sndr_db();
    if (error_power <= 0.0 || sndr_samples == 0) return 999.0;
    return 10.0 * $log10(signal_power / error_power);
  endfunction
endclass
