// tsl_clk_gen: a free-running clock of a real half period (ps), with a start phase; edges
// fall on the nearest picosecond of n x half, so a period 200 ppm off the nominal keeps its
// average exactly (no accumulated rounding). run_i low holds the clock low (a die that the
// test does not use).
module tsl_clk_gen (
  input  logic run_i,  // clock runs
  output logic clk_o   // the clock
);
  timeunit 1ps; timeprecision 1ps;
  real         half_ps = 1250.0;  // half period
  int unsigned phase_ps = 0;      // first rising edge
  bit          started = 0;

  initial begin
    longint n;
    real t0;
    clk_o = 1'b0;
    #1;
    wait (run_i === 1'b1);
    #(phase_ps);
    started = 1;
    t0 = $realtime;
    n = 0;
    forever begin
      longint t_next;
      clk_o = ~clk_o;
      n++;
      t_next = longint'(t0 + real'(n) * half_ps + 0.5);
      #(t_next - longint'($realtime));
    end
  end
endmodule
