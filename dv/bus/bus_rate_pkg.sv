// bus_rate_pkg: counters of the bus trace path's rate monitor (bus_rate_mon), per tap, read by
// the bus tests of tb_dts. A test sets `on` while its traffic runs and calls clear() first.
// Counts in system cycles unless named trace cycles:
//   cyc        cycles counted
//   ent        entries of the tap cycles offered to the encoder's buffer (control entry, group
//              A, group B), written or dropped: what the tap asks of the message builder
//   pop        entries the message builder took
//   msgs       messages the packetizer accepted
//   msg_stall  cycles with a message offered and not accepted (packetizer busy)
//   words      words the packetizer wrote into the dual-clock FIFO
//   fifo_wait  cycles in which the packetizer holds a packet but the FIFO lacks room for it
//   drop       tap cycles dropped (overflow), split by what held the buffer back in that
//              cycle: drop_fun the packetizer waits for FIFO room (funnel share), drop_pktz
//              else a message waits for the packetizer, drop_bld else the builder itself
//   tcyc       trace cycles counted; fun_words words the funnel took from the tap's FIFO,
//              fun_wait trace cycles with a word offered and not taken
package bus_rate_pkg;
  localparam int unsigned MAX_TAPS = 4;

  bit on;
  longint unsigned cyc;
  longint unsigned tcyc;
  longint unsigned ent[MAX_TAPS];
  longint unsigned pop[MAX_TAPS];
  longint unsigned msgs[MAX_TAPS];
  longint unsigned msg_stall[MAX_TAPS];
  longint unsigned words[MAX_TAPS];
  longint unsigned fifo_wait[MAX_TAPS];
  longint unsigned drop[MAX_TAPS];
  longint unsigned drop_fun[MAX_TAPS];
  longint unsigned drop_pktz[MAX_TAPS];
  longint unsigned drop_bld[MAX_TAPS];
  longint unsigned fun_words[MAX_TAPS];
  longint unsigned fun_wait[MAX_TAPS];

  function automatic void clear();
    cyc  = 0;
    tcyc = 0;
    for (int j = 0; j < MAX_TAPS; j++) begin
      ent[j]       = 0;
      pop[j]       = 0;
      msgs[j]      = 0;
      msg_stall[j] = 0;
      words[j]     = 0;
      fifo_wait[j] = 0;
      drop[j]      = 0;
      drop_fun[j]  = 0;
      drop_pktz[j] = 0;
      drop_bld[j]  = 0;
      fun_words[j] = 0;
      fun_wait[j]  = 0;
    end
  endfunction
endpackage
