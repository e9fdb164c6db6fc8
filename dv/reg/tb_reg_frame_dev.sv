// tb_reg_frame_dev: dummy register frame for the register-path test. NREGS 32-bit registers
// at offsets 0, 4, ..; any other offset answers err and changes nothing. Writes honour
// wstrb. Each access is acknowledged 1 + 0..MAX_LAT cycles after req rises (idl_reg_if
// device: ack one cycle wide, rdata and err valid with it). Reset value of register i is
// {TAG, i}. Counts the writes it has carried out, for the testbench's checks.
module tb_reg_frame_dev #(
  parameter int unsigned NREGS   = 16,  // registers in the frame
  parameter int unsigned MAX_LAT = 6,   // extra random acknowledge latency, cycles
  parameter logic [15:0] TAG     = '0   // upper half of every reset value
) (
  input  logic        clk_i,    // frame clock
  input  logic        rst_ni,   // frame reset
  input  logic        req_i,    // idl_reg_if req
  input  logic        we_i,     // write
  input  logic [11:0] addr_i,   // byte offset
  input  logic [31:0] wdata_i,  // write data
  input  logic [3:0]  wstrb_i,  // write strobes
  output logic        ack_o,    // one-cycle acknowledge
  output logic [31:0] rdata_o,  // read data with ack
  output logic        err_o     // error with ack
);

  logic [31:0] regs_q [NREGS];  // register contents
  int unsigned writes_done;     // writes carried out since reset
  int unsigned wait_left;       // cycles until the acknowledge
  bit          busy;            // an access is being served

  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] wdata,
                                        input logic [3:0] strb);
    logic [31:0] res = old;
    for (int b = 0; b < 4; b++) begin
      if (strb[b]) res[8*b+:8] = wdata[8*b+:8];
    end
    return res;
  endfunction

  logic [48:0] cmd_q;  // {we, addr, wdata, wstrb} at the start of the access

  // The host must hold req and the command until the acknowledge.
  always @(posedge clk_i) begin
    if (rst_ni && busy) begin
      if (!req_i) begin
        $display("TEST FAILED: %m: req dropped before ack");
        $fatal(1, "req dropped");
      end
      if (cmd_q != {we_i, addr_i, wdata_i, wstrb_i}) begin
        $display("TEST FAILED: %m: command changed before ack");
        $fatal(1, "command changed");
      end
    end
  end

  always @(posedge clk_i) begin
    ack_o   <= 1'b0;
    rdata_o <= '0;
    err_o   <= 1'b0;
    if (!rst_ni) begin
      for (int i = 0; i < NREGS; i++) regs_q[i] <= {TAG, 16'(i)};
      writes_done <= 0;
      busy        <= 1'b0;
    end else if (!busy && req_i && !ack_o) begin
      busy      <= 1'b1;
      wait_left <= $urandom_range(0, MAX_LAT);
      cmd_q     <= {we_i, addr_i, wdata_i, wstrb_i};
    end else if (busy && wait_left != 0) begin
      wait_left <= wait_left - 1;
    end else if (busy) begin
      // Serve the access with the command as held by the host.
      automatic int unsigned idx = 32'(addr_i[11:2]);
      busy  <= 1'b0;
      ack_o <= 1'b1;
      if (idx >= NREGS || addr_i[1:0] != 2'b00) begin
        err_o <= 1'b1;
      end else if (we_i) begin
        regs_q[idx] <= merge(regs_q[idx], wdata_i, wstrb_i);
        writes_done <= writes_done + 1;
      end else begin
        rdata_o <= regs_q[idx];
      end
    end
  end

endmodule
