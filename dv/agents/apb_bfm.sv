// apb_bfm: APB4 requester bus-functional model driving an apb_if.
// One transfer at a time: optional random idle cycles, a one-cycle setup phase (psel high,
// penable low), then the access phase (penable high) until the completer raises pready.
// prdata and pslverr are taken in the pready cycle. Outputs are driven with nonblocking
// assignments right after a rising pclk edge, so a completer sampling at the next edge sees
// stable values; inputs are read right after the edge, i.e. the values the completer held
// during the cycle that ended. A transfer called in the time step of the edge that ended the
// previous one starts its setup phase in the next cycle (back-to-back, no idle cycle).
// A cycle watchdog of timeout_cycles access-phase cycles ends a hung transfer with
// TEST FAILED. The caller issues one transfer at a time (no internal arbitration).
class apb_bfm;
  localparam int unsigned AW = idl_pkg::APB_ADDR_W;
  localparam int unsigned DW = idl_pkg::REG_DATA_W;
  localparam int unsigned SW = idl_pkg::REG_STRB_W;

  virtual apb_if vif;

  // Knobs
  int unsigned timeout_cycles = 70000;  // access-phase cycles before TEST FAILED
  int unsigned idle_pct = 0;            // probability (0..100) of idle cycles before a transfer
  int unsigned idle_max = 4;            // idle cycles inserted: 1..idle_max when chosen
  logic [2:0]  pprot = 3'b000;          // PPROT driven on every transfer
  bit          verbose = 0;             // print every transfer

  // Statistics
  int unsigned n_writes;
  int unsigned n_reads;
  int unsigned n_errors;       // transfers answered with pslverr
  int unsigned n_wait_cycles;  // access-phase cycles with pready low

  // Time of the last rising edge this model waited for; a transfer that starts at another
  // time first synchronizes to the next edge.
  protected time     last_edge;
  protected bit      edge_seen;
  protected bit [31:0] rng_state;

  function new(virtual apb_if vif_i, int unsigned seed = 1);
    vif = vif_i;
    rng_state = (seed == 0) ? 32'h1234_5678 : seed;
    edge_seen = 0;
  endfunction

  // xorshift32: deterministic and fast, independent of the simulator's seed.
  protected function int unsigned rand32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  protected function int unsigned rand_range(int unsigned lo, int unsigned hi);
    return lo + (rand32() % (hi - lo + 1));
  endfunction

  protected task wait_edge();
    @(posedge vif.pclk);
    last_edge = $time;
    edge_seen = 1;
  endtask

  // Drive the bus idle now (call once at time 0, before reset is released).
  function void init();
    vif.psel    <= 1'b0;
    vif.penable <= 1'b0;
    vif.pwrite  <= 1'b0;
    vif.paddr   <= '0;
    vif.pwdata  <= '0;
    vif.pstrb   <= '0;
    vif.pprot   <= pprot;
  endfunction

  task write(input logic [16:0] addr, input logic [31:0] data, input logic [3:0] strb,
             output bit err);
    logic [DW-1:0] unused_rdata;
    transfer(1'b1, addr, data, strb, unused_rdata, err);
    n_writes++;
    if (verbose)
      $display("%0t apb_bfm: write %05h = %08h strb %1h err %0d", $time, addr, data, strb, err);
  endtask

  task read(input logic [16:0] addr, output logic [31:0] data, output bit err);
    transfer(1'b0, addr, '0, '0, data, err);
    n_reads++;
    if (verbose) $display("%0t apb_bfm: read  %05h = %08h err %0d", $time, addr, data, err);
  endtask

  protected task transfer(input bit wr, input logic [AW-1:0] addr, input logic [DW-1:0] wdata,
                          input logic [SW-1:0] strb, output logic [DW-1:0] rdata, output bit err);
    int unsigned waits;
    if (!edge_seen || last_edge != $time) wait_edge();
    if (idle_pct != 0 && rand_range(1, 100) <= idle_pct) begin
      vif.psel    <= 1'b0;
      vif.penable <= 1'b0;
      repeat (rand_range(1, (idle_max == 0) ? 1 : idle_max)) wait_edge();
    end
    // Setup phase: the APB4 specification keeps pstrb low for reads.
    vif.psel    <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite  <= wr;
    vif.paddr   <= addr;
    vif.pwdata  <= wr ? wdata : '0;
    vif.pstrb   <= wr ? strb : '0;
    vif.pprot   <= pprot;
    wait_edge();
    // Access phase
    vif.penable <= 1'b1;
    waits = 0;
    forever begin
      wait_edge();
      if (vif.pready === 1'b1) break;
      if (vif.pready !== 1'b0) begin
        $display("TEST FAILED: apb_bfm: pready is %b at %05h", vif.pready, addr);
        $fatal(1);
      end
      waits++;
      n_wait_cycles++;
      if (waits >= timeout_cycles) begin
        $display("TEST FAILED: apb_bfm: no pready within %0d cycles, %s %05h", timeout_cycles,
                 wr ? "write" : "read", addr);
        $fatal(1);
      end
    end
    rdata = vif.prdata;
    err   = (vif.pslverr === 1'b1);
    if (vif.pslverr !== 1'b0 && vif.pslverr !== 1'b1) begin
      $display("TEST FAILED: apb_bfm: pslverr is %b at %05h", vif.pslverr, addr);
      $fatal(1);
    end
    if (err) n_errors++;
    vif.psel    <= 1'b0;
    vif.penable <= 1'b0;
  endtask
endclass
