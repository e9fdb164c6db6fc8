// axi_mem_cov: covergroups of the memory sink's bursts as axi_mem_agent sees them
// (doc/testplan.rst, Memory sink, Cover points), sampled at each B handshake and at each
// reset: burst length (short or 16 beats) and the strobes of its last beat, every failing
// response with the bursts still outstanding after it and whether an earlier one failed, and
// the bursts outstanding when a reset begins. The ring, threshold and trigger points depend
// on the sink's registers and are counted by the tests, which fail when they are not reached.
class axi_mem_cov;
  covergroup cg_burst with function sample (int unsigned beats, logic [7:0] last_strb);
    cp_beats: coverpoint beats {bins short_burst = {[1 : 15]}; bins full = {16};}
    cp_last_strb: coverpoint last_strb {bins full = {8'hFF}; bins half = {8'h0F};}
  endgroup

  covergroup cg_err with function sample (
    logic [1:0] resp, int unsigned out_after, int unsigned earlier_errors
  );
    cp_resp: coverpoint resp {bins slverr = {2'b10}; bins decerr = {2'b11};}
    cp_later: coverpoint out_after {bins none = {0}; bins later_outstanding = {[1 : $]};}
    cp_nth: coverpoint earlier_errors {bins first = {0}; bins later = {[1 : $]};}
  endgroup

  covergroup cg_reset with function sample (int unsigned outstanding);
    cp_out: coverpoint outstanding {bins none = {0}; bins some = {[1 : $]};}
  endgroup

  function new();
    cg_burst = new();
    cg_err = new();
    cg_reset = new();
  endfunction
endclass
