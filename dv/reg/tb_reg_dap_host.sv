// tb_reg_dap_host: idl_reg_if host standing in for the debug-access port at the register
// arbiter. While run is high it issues random accesses: reads of frame-0 ID and CFG0 and
// reads and writes of registers DAP_FIRST..NREGS-1 of dummy frame DAP_FRAME, which no other
// host touches, and checks every answer against its own model. Drives at the falling edge.
module tb_reg_dap_host #(
  parameter int unsigned NREGS     = 16,         // registers of the dummy frame
  parameter int unsigned DAP_FRAME = 3,          // dummy frame used by this host
  parameter int unsigned DAP_FIRST = 12,         // first register owned by this host
  parameter logic [31:0] EXP_ID    = '0,         // expected frame-0 ID
  parameter logic [31:0] EXP_CFG0  = '0,         // expected frame-0 CFG0
  parameter logic [15:0] TAG       = 16'hA003    // reset tag of the dummy frame
) (
  input  logic clk_i,   // system clock
  input  logic run_i,   // issue accesses
  idl_reg_if.host bus   // arbiter's debug-access port (AW = 17)
);

  logic [31:0] model [NREGS];
  int unsigned n_done;  // accesses completed

  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] wdata,
                                        input logic [3:0] strb);
    logic [31:0] res = old;
    for (int b = 0; b < 4; b++) begin
      if (strb[b]) res[8*b+:8] = wdata[8*b+:8];
    end
    return res;
  endfunction

  task automatic fail(input string why);
    $display("TEST FAILED: %s", why);
    $fatal(1, "%s", why);
  endtask

  // One access: request held until ack, low in the cycle after it.
  task automatic access (input bit we, input logic [16:0] addr, input logic [31:0] wdata,
                         input logic [3:0] wstrb, output logic [31:0] rdata, output bit err);
    int unsigned waited = 0;
    @(negedge clk_i);
    bus.req   = 1'b1;
    bus.we    = we;
    bus.addr  = addr;
    bus.wdata = wdata;
    bus.wstrb = we ? wstrb : 4'b0000;
    forever begin
      @(negedge clk_i);
      if (bus.ack) break;
      waited++;
      if (waited > 5000) fail("debug-access host: no ack");
    end
    // ack is high in this cycle: req stays high through its closing edge and is low in the
    // next cycle.
    rdata = bus.rdata;
    err   = bus.err;
    @(negedge clk_i);
    bus.req = 1'b0;
    n_done++;
  endtask

  initial begin
    bus.req   = 1'b0;
    bus.we    = 1'b0;
    bus.addr  = '0;
    bus.wdata = '0;
    bus.wstrb = '0;
    n_done    = 0;
    for (int i = 0; i < NREGS; i++) model[i] = {TAG, 16'(i)};
    forever begin
      @(negedge clk_i);
      if (run_i) begin
        automatic int unsigned kind = $urandom_range(0, 3);
        automatic int unsigned idx  = $urandom_range(DAP_FIRST, NREGS - 1);
        automatic logic [16:0] dev_addr = {5'(DAP_FRAME), 12'(idx * 4)};
        automatic logic [31:0] rd;
        automatic bit          err;
        if (kind == 0) begin
          access (1'b0, 17'h0_0000, '0, '0, rd, err);
          if (err || rd !== EXP_ID) fail($sformatf("debug-access host: ID read %h", rd));
        end else if (kind == 1) begin
          access (1'b0, 17'h0_0008, '0, '0, rd, err);
          if (err || rd !== EXP_CFG0) fail($sformatf("debug-access host: CFG0 read %h", rd));
        end else if (kind == 2) begin
          automatic logic [31:0] d = $urandom();
          automatic logic [3:0]  s = 4'($urandom_range(0, 15));
          access (1'b1, dev_addr, d, s, rd, err);
          if (err) fail("debug-access host: write error");
          model[idx] = merge(model[idx], d, s);
        end else begin
          access (1'b0, dev_addr, '0, '0, rd, err);
          if (err || rd !== model[idx]) begin
            fail($sformatf(
                 "debug-access host: frame %0d reg %0d read %h, expected %h",
                 DAP_FRAME,
                 idx,
                 rd,
                 model[idx]
                 ));
          end
        end
      end
    end
  end

endmodule
