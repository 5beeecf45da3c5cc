// =============================================================================
// tb_recorder.svh : input timeline and observation files
// =============================================================================

// Fields are hexadecimal without a prefix. The bit-accurate model replays
// timeline.txt and writes its expectation in the format of observed.txt.
class tb_recorder;
  int timeline;
  int observed;
  int ideal;
  int meta;

  function new(string dir, string test);
    timeline = $fopen({dir, "/timeline.txt"}, "w");
    observed = $fopen({dir, "/observed.txt"}, "w");
    ideal    = $fopen({dir, "/ideal.txt"}, "w");
    meta     = $fopen({dir, "/meta.txt"}, "w");
    if (timeline == 0 || observed == 0 || ideal == 0 || meta == 0)
      $fatal(1, "cannot open the output files in %s", dir);
    $fdisplay(timeline, "# timeline of test %s, written by tb_top", test);
    $fdisplay(observed, "# observation of test %s, written by tb_top", test);
    $fdisplay(ideal, "# ideal input of test %s, written by tb_top: cycle x[0] .. x[15]", test);
    $fdisplay(meta, "# run description of test %s, written by tb_top", test);
    $fdisplay(meta, "test %s", test);
  endfunction

  // Timeline
  function void reset_cycle(longint cycle);
    $fdisplay(timeline, "R %0h", cycle);
  endfunction

  function void inputs(longint cycle, bit valid, bit [15:0] ovr, bit [191:0] data, bit tready);
    $fdisplay(timeline, "C %0h %0h %h %h %0h", cycle, valid, ovr, data, tready);
  endfunction

  function void apb_write(longint cycle, bit [11:0] addr, bit [31:0] data, bit [3:0] strb,
                          bit slverr);
    $fdisplay(timeline, "W %0h %h %h %h", cycle, addr, data, strb);
    $fdisplay(observed, "E %0h %h %0h", cycle, addr, slverr);
  endfunction

  function void apb_read(longint cycle, bit [11:0] addr, bit [31:0] data, bit slverr);
    $fdisplay(timeline, "Q %0h %h", cycle, addr);
    $fdisplay(observed, "Q %0h %h %h %0h", cycle, addr, data, slverr);
  endfunction

  // Observation
  function void beat(longint cycle, bit [255:0] tdata, bit [39:0] tuser);
    $fdisplay(observed, "B %0h %h %h", cycle, tdata, tuser);
  endfunction

  function void inject(longint cycle, bit [15:0] strobes, bit [11:0] dac, bit irq);
    $fdisplay(observed, "I %0h %h %h %0h", cycle, strobes, dac, irq);
  endfunction

  // Ideal samples of one aligned block
  function void ideal_block(longint cycle, real x[LANES]);
    string line;
    line = $sformatf("%0h", cycle);
    foreach (x[k]) line = {line, $sformatf(" %.9e", x[k])};
    $fdisplay(ideal, "%s", line);
  endfunction

  function void note(string text);
    $fdisplay(meta, "%s", text);
  endfunction

  function void close();
    $fclose(timeline);
    $fclose(observed);
    $fclose(ideal);
    $fclose(meta);
  endfunction
endclass
