// tport_capture: capture device of the parallel trace port (doc/tport.rst, Pin mapping and
// bit order). While on, it samples the pins once per tp_clk cycle, at the falling edge: the
// pins are registers launched on the rising edge, so the sample holds the cycle's rise beat
// (data_rise, ctl_rise) and its fall beat (data_fall, ctl_fall), as the SoC's DDR cell
// drives them, with clk_en (the forwarded clock pulses in that cycle) and the bench's
// has_words hook. Checks made at every sample, from the same page: pins at or above the
// active width w are 0 on both edges while clk_en is high; every pin is 0 while clk_en is low
// (the port disabled); the X/Z-free state of every pin. It keeps the samples in order for
// tport_decoder; start() may be called at any cycle (the decoder aligns on its own).
class tport_capture;
  virtual tport_if vif;
  string           name = "tport capture";

  // Samples of the current capture, one entry per tp_clk cycle
  logic [15:0] rise[$];
  logic [15:0] fall[$];
  bit   [1:0]  ctl[$];       // {ctl_fall, ctl_rise}
  bit          en[$];        // clk_en
  bit          words[$];     // has_words
  int unsigned w = 1;        // active width checked (set by the test)
  bit          on;           // sampling
  longint      n_cycles;     // cycles since the agent started (free running)
  int unsigned n_errors;
  string       first_error;

  function new(virtual tport_if vif);
    this.vif = vif;
  endfunction

  function void clear();
    rise.delete();
    fall.delete();
    ctl.delete();
    en.delete();
    words.delete();
    n_errors = 0;
    first_error = "";
  endfunction

  // Starts a capture at the next falling edge (keeps nothing of the previous one).
  function void start();
    clear();
    on = 1;
  endfunction

  function void stop();
    on = 0;
  endfunction

  protected function void error(string e);
    if (n_errors == 0) first_error = $sformatf("port cycle %0d of the capture: %s", rise.size(), e);
    n_errors++;
  endfunction

  // Free-running sampler; call once from an initial block.
  task run();
    forever begin
      @(negedge vif.clk);
      n_cycles++;
      if (!on) continue;
      sample ();
    end
  endtask

  protected function void sample ();
    logic [15:0] r;
    logic [15:0] f;
    logic [15:0] hi;
    r = vif.data_rise;
    f = vif.data_fall;
    if ($isunknown({r, f, vif.ctl_rise, vif.ctl_fall, vif.clk_en}))
      error($sformatf(
            "unknown pin value: rise %h fall %h ctl %b%b en %b",
            r,
            f,
            vif.ctl_fall,
            vif.ctl_rise,
            vif.clk_en
            ));
    hi = (w >= 16) ? 16'h0 : ~16'((1 << w) - 1);
    if (vif.clk_en === 1'b1 && (((r | f) & hi) != 0))
      error($sformatf("pins at or above the width %0d not 0: rise %h fall %h", w, r, f));
    if (vif.clk_en === 1'b0 && (r != 0 || f != 0 || vif.ctl_rise !== 1'b0 || vif.ctl_fall !== 1'b0))
      error(
        $sformatf(
        "port disabled (clk_en 0) but rise %h fall %h ctl %b%b", r, f, vif.ctl_fall, vif.ctl_rise));
    rise.push_back(r);
    fall.push_back(f);
    ctl.push_back({vif.ctl_fall === 1'b1, vif.ctl_rise === 1'b1});
    en.push_back(vif.clk_en === 1'b1);
    words.push_back(vif.has_words === 1'b1);
  endfunction
endclass
