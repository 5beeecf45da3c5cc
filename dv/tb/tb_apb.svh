// =============================================================================
// tb_apb.svh : APB4 requester with setup and access phases
// =============================================================================

class tb_apb_request;
  bit            write;
  bit     [11:0] addr;
  bit     [31:0] data;
  bit     [ 3:0] strb;
  longint        not_before;  // earliest cycle of the setup phase
  bit            setup_in_reset;  // setup phase may fall in the last reset cycle
  bit            done;
  bit            aborted;
  bit     [31:0] rdata;
  bit            slverr;
  longint        access_cycle;
endclass

class tb_apb_driver;
  tb_apb_request        queue                               [$];
  tb_apb_request        current;
  int                   phase;  // 0 idle, 1 setup, 2 access
  tb_rng                rng;

  // Driven values for this cycle
  bit                   psel;
  bit                   penable;
  bit                   pwrite;
  bit            [11:0] paddr;
  bit            [31:0] pwdata;
  bit            [ 3:0] pstrb;
  bit            [ 2:0] pprot;

  function new(tb_rng rng);
    this.rng = rng;
    phase    = 0;
    current  = null;
  endfunction

  function tb_apb_request post(bit write, bit [11:0] addr, bit [31:0] data, bit [3:0] strb,
                               longint not_before = 0);
    tb_apb_request req = new();
    req.write      = write;
    req.addr       = addr;
    req.data       = data;
    req.strb       = strb;
    req.not_before = not_before;
    queue.push_back(req);
    return req;
  endfunction

  function bit idle();
    return phase == 0 && queue.size() == 0;
  endfunction

  // Signals of cycle `cycle`; `in_reset` is rst_n low in this cycle and
  // `last_reset` marks the final reset cycle
  function void drive(longint cycle, bit in_reset, bit last_reset);
    if (in_reset && phase != 0 && !(phase == 1 && current.setup_in_reset)) begin
      current.done    = 1;
      current.aborted = 1;
      phase           = 0;
    end
    if (phase == 1) phase = 2;
    else if (phase == 0 && queue.size() != 0 && queue[0].not_before <= cycle
             && (!in_reset || (last_reset && queue[0].setup_in_reset))) begin
      current = queue.pop_front();
      phase   = 1;
    end

    pprot = 3'(rng.next());
    if (phase == 0) begin
      psel    = 0;
      penable = 0;
      pwrite  = 1'(rng.next());
      paddr   = 12'(rng.next());
      pwdata  = 32'(rng.next());
      pstrb   = 4'(rng.next());
    end else begin
      psel    = 1;
      penable = phase == 2;
      pwrite  = current.write;
      paddr   = current.addr;
      pwdata  = current.write ? current.data : 32'(rng.next());
      pstrb   = current.write ? current.strb : 4'h0;
    end
  endfunction

  // End of cycle: completes an access phase that saw PREADY
  function tb_apb_request finish(longint cycle, bit pready, bit [31:0] prdata, bit pslverr);
    tb_apb_request req = null;
    if (phase == 2 && pready) begin
      req              = current;
      req.rdata        = prdata;
      req.slverr       = pslverr;
      req.access_cycle = cycle;
      req.done         = 1;
      phase            = 0;
    end
    return req;
  endfunction
endclass
