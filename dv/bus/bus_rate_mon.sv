// bus_rate_mon: rate monitor of each tap's trace path in tb_dts (bound into tb_dts by
// dv/bus/bind_bus_rate.sv). It reaches the encoder's buffer writer and message link, the
// packetizer and the dual-clock FIFO of each tap's idl_tap_trace
// (dut.u_sys_dom.g_tap[j].u_tap_dom.u_tap_trace) by hierarchical name and counts, while
// bus_rate_pkg::on, what bus_rate_pkg lists. Observation only; a rename of those
// nets stops the build of tb_dts.
module bus_rate_mon #(
  parameter int unsigned NT = 4  // taps
) (
  input logic sys_clk,   // system clock of the testbench
  input logic trace_clk  // trace clock of the testbench
);
  logic [NT-1:0]      g_act;      // a tap cycle reaches the buffer writer
  logic [NT-1:0][3:0] n_ent;      // its entries
  logic [NT-1:0]      drop;       // it is dropped
  logic [NT-1:0]      pop;        // the message builder takes an entry
  logic [NT-1:0]      msg_valid;
  logic [NT-1:0]      msg_ready;
  logic [NT-1:0]      w_valid;    // packetizer word into the FIFO
  logic [NT-1:0]      w_ready;
  logic [NT-1:0]      pk_hold;    // packetizer stage 2 holds a packet
  logic [NT-1:0]      f_valid;    // FIFO word offered to the funnel
  logic [NT-1:0]      f_ready;

  for (genvar j = 0; j < NT; j++) begin : g_tap
    assign g_act[j]     = tb_dts.dut.u_sys_dom.g_tap[j].u_tap_dom.u_tap_trace.u_bte.u_buf.g_act_i;
    assign n_ent[j]     = 4'(tb_dts.dut.u_sys_dom.g_tap[j].u_tap_dom.u_tap_trace.u_bte.u_buf.n_ent);
    assign drop[j]      = tb_dts.dut.u_sys_dom.g_tap[j].u_tap_dom.u_tap_trace.u_bte.u_buf.drop;
    assign pop[j]       = tb_dts.dut.u_sys_dom.g_tap[j].u_tap_dom.u_tap_trace.u_bte.u_buf.pop_i;
    assign msg_valid[j] = tb_dts.dut.u_sys_dom.g_tap[j].u_tap_dom.u_tap_trace.msg.valid;
    assign msg_ready[j] = tb_dts.dut.u_sys_dom.g_tap[j].u_tap_dom.u_tap_trace.msg.ready;
    assign w_valid[j]   =
        tb_dts.dut.u_sys_dom.g_tap[j].u_tap_dom.u_tap_trace.u_link.pkt_out.valid[0];
    assign w_ready[j]   =
        tb_dts.dut.u_sys_dom.g_tap[j].u_tap_dom.u_tap_trace.u_link.pkt_out.ready[0];
    assign pk_hold[j]   =
        tb_dts.dut.u_sys_dom.g_tap[j].u_tap_dom.u_tap_trace.u_link.u_pktz.s2_valid_q;
    assign f_valid[j]   = tb_dts.dut.u_sys_dom.g_tap[j].u_tap_dom.u_tap_trace.fifo_valid_o;
    assign f_ready[j]   = tb_dts.dut.u_sys_dom.g_tap[j].u_tap_dom.u_tap_trace.fifo_ready_i;
  end

  always @(posedge sys_clk) begin
    if (bus_rate_pkg::on) begin
      bus_rate_pkg::cyc++;
      for (int j = 0; j < NT; j++) begin
        if (g_act[j]) bus_rate_pkg::ent[j] += n_ent[j];
        if (pop[j]) bus_rate_pkg::pop[j]++;
        if (msg_valid[j] && msg_ready[j]) bus_rate_pkg::msgs[j]++;
        if (msg_valid[j] && !msg_ready[j]) bus_rate_pkg::msg_stall[j]++;
        if (w_valid[j] && w_ready[j]) bus_rate_pkg::words[j]++;
        if (pk_hold[j] && !w_valid[j]) bus_rate_pkg::fifo_wait[j]++;
        if (drop[j]) begin
          bus_rate_pkg::drop[j]++;
          if (pk_hold[j] && !w_valid[j]) bus_rate_pkg::drop_fun[j]++;
          else if (msg_valid[j] && !msg_ready[j]) bus_rate_pkg::drop_pktz[j]++;
          else bus_rate_pkg::drop_bld[j]++;
        end
      end
    end
  end

  always @(posedge trace_clk) begin
    if (bus_rate_pkg::on) begin
      bus_rate_pkg::tcyc++;
      for (int j = 0; j < NT; j++) begin
        if (f_valid[j] && f_ready[j]) bus_rate_pkg::fun_words[j]++;
        if (f_valid[j] && !f_ready[j]) bus_rate_pkg::fun_wait[j]++;
      end
    end
  end
endmodule
