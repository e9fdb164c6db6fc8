// bus_decoder: placeholder, replaced once the bus record format is specified.
class bus_decoder;
  int unsigned tap;
  int unsigned num_taps;
  function new(int unsigned tap, int unsigned num_taps);
    this.tap = tap;
    this.num_taps = num_taps;
  endfunction
endclass
