// tb_apb_master: APB4 master driver (setup phase, access phase with wait states, PSTRB,
// PSLVERR). Drives at the falling edge of the clock and samples 1 time unit later, so every
// sample is the value the next rising edge sees. Each access returns its data, its error
// flag and its length in clock cycles from the setup phase to the completing edge. An access
// that takes more than max_wait cycles ends the test. Wrapped in a package so that every
// compilation-unit model (slang, Verilator) sees the same declaration.
package tb_apb_pkg;
  class tb_apb_master;
    virtual tb_apb_if vif;
    int unsigned      max_wait;     // cycles before an access counts as hung
    int unsigned      n_access;     // accesses done
    int unsigned      idle_max;     // idle cycles inserted between accesses: 0..idle_max

    function new(virtual tb_apb_if vif, int unsigned max_wait);
      this.vif      = vif;
      this.max_wait = max_wait;
      this.n_access = 0;
      this.idle_max = 2;
    endfunction

    // Bus idle; call once before the first access.
    task idle();
      vif.psel    = 1'b0;
      vif.penable = 1'b0;
      vif.pwrite  = 1'b0;
      vif.paddr   = '0;
      vif.pwdata  = '0;
      vif.pstrb   = '0;
      vif.pprot   = '0;
    endtask

    // One transfer. For reads pstrb is driven zero (APB4) and wdata random.
    task access (input bit write, input logic [16:0] addr, input logic [31:0] wdata,
                 input logic [3:0] strb, output logic [31:0] rdata, output bit err,
                 output int unsigned cycles);
      int unsigned wait_n = 0;
      repeat ($urandom_range(0, idle_max)) @(negedge vif.clk);
      // Setup phase.
      @(negedge vif.clk);
      vif.psel    = 1'b1;
      vif.penable = 1'b0;
      vif.pwrite  = write;
      vif.paddr   = addr;
      vif.pwdata  = write ? wdata : $urandom();
      vif.pstrb   = write ? strb : 4'b0000;
      vif.pprot   = 3'($urandom_range(0, 7));
      // Access phase, held until PREADY.
      @(negedge vif.clk);
      vif.penable = 1'b1;
      cycles      = 1;
      forever begin
        #1;
        cycles++;
        if (vif.pready) break;
        wait_n++;
        if (wait_n > max_wait) begin
          $display("TEST FAILED: APB access to %h hung for %0d cycles", addr, wait_n);
          $fatal(1, "APB hang");
        end
        @(negedge vif.clk);
      end
      rdata = vif.prdata;
      err   = vif.pslverr;
      n_access++;
      // The transfer completes at the coming rising edge; the bus goes idle after it.
      @(negedge vif.clk);
      vif.psel    = 1'b0;
      vif.penable = 1'b0;
      vif.pwrite  = 1'b0;
      vif.pstrb   = 4'b0000;
    endtask

    task write(input logic [16:0] addr, input logic [31:0] wdata, input logic [3:0] strb,
               output bit err);
      logic [31:0] unused_rdata;
      int unsigned unused_cycles;
      access (1'b1, addr, wdata, strb, unused_rdata, err, unused_cycles);
    endtask

    task read(input logic [16:0] addr, output logic [31:0] rdata, output bit err);
      int unsigned unused_cycles;
      access (1'b0, addr, '0, 4'b0000, rdata, err, unused_cycles);
    endtask
  endclass
endpackage
