// tsl_ts_mon: timestamp checks of one die (doc/ts_link.rst, Follower correction and Forward
// steps and the receivers; doc/timestamp.rst). While armed (the test sets it after its last
// TS_CTRL.LOAD), and out of reset:
// - the generator's count (a probe of the count register in the trace-domain wrapper,
//   sampled at every falling trace edge) never decreases;
// - every sample of the core-0 and system-domain receivers' timestamps (at every falling
//   edge of their clocks) never decreases and is a value the count has held (one of its last
//   runs of consecutive values: a receiver shows the old or the new value of a step, never a
//   mix);
// - the timestamp of every message core 0's encoder hands to its packetizer never decreases.
// "Decreases" is taken modulo 2^48 (tsl_pkg::sdiff48): the 48-bit count wraps to 0 after
// all ones and goes on counting up (doc/timestamp.rst), so the wrap is a step of +1.
// Counts: samples, forward steps seen on the count, longest step, wraps of the count.
// Disarming forgets every last value (the test loads a count while disarmed).
module tsl_ts_mon (
  input logic        rst_ni,      // die reset
  input logic        trace_clk_i,
  input logic [47:0] count_i,     // generator count register
  input logic        core_clk_i,
  input logic [47:0] core_ts_i,   // core 0 receiver output
  input logic        msg_valid_i, // core 0 message link to its packetizer
  input logic        msg_ready_i,
  input logic [47:0] msg_ts_i,
  input logic [7:0]  msg_type_i,  // its packet type (for the report)
  input logic        sys_clk_i,
  input logic [47:0] sys_ts_i     // system-domain receiver output
);
  localparam int unsigned RUNS = 8;
  string       name = "die";
  bit          armed = 0;
  longint unsigned n_count = 0;
  longint unsigned n_recv = 0;
  longint unsigned n_msg = 0;
  int unsigned n_steps = 0;      // count advanced by more than one in a cycle
  int unsigned n_wraps = 0;      // count passed from all ones to 0 (or over it by a step)
  longint unsigned max_step = 0;
  logic [47:0] run_lo[RUNS];     // runs of consecutive values the count held, newest at 0
  logic [47:0] run_hi[RUNS];
  int unsigned n_runs = 0;
  logic [47:0] last_count;
  logic [47:0] last_core;
  logic [47:0] last_sys;
  logic [47:0] last_msg;
  logic [7:0]  last_type;
  bit          have_count = 0;
  bit          have_core = 0;
  bit          have_sys = 0;
  bit          have_msg = 0;

  function automatic void fail(string why);
    $display("TEST FAILED: %0t %s: %s", $time, name, why);
    $fatal(1);
  endfunction

  function automatic bit held(logic [47:0] v);
    for (int i = 0; i < int'(n_runs); i++)
    if (tsl_pkg::sdiff48(v, run_lo[i]) >= 0 && tsl_pkg::sdiff48(run_hi[i], v) >= 0) return 1;
    return 0;
  endfunction

  // v is earlier than last (modulo 2^48)
  function automatic bit earlier(logic [47:0] v, logic [47:0] last);
    return tsl_pkg::sdiff48(v, last) < 0;
  endfunction

  always @(negedge trace_clk_i) begin
    if (!armed || rst_ni !== 1'b1) begin
      have_count = 0;
      have_core = 0;
      have_sys = 0;
      have_msg = 0;
      n_count = 0;
      n_runs = 0;
    end else begin
      if ($isunknown(count_i)) fail("count unknown");
      n_count++;
      if (have_count && count_i < last_count && !earlier(count_i, last_count)) n_wraps++;
      if (!have_count || tsl_pkg::sdiff48(
          count_i, last_count
        ) > 1 || earlier(
          count_i, last_count
        )) begin
        if (have_count && earlier(count_i, last_count))
          fail($sformatf("count decreased from %0d to %0d", last_count, count_i));
        if (have_count) begin
          n_steps++;
          if (tsl_pkg::sdiff48(count_i, last_count) > longint'(max_step))
            max_step = tsl_pkg::sdiff48(count_i, last_count);
        end
        for (int i = RUNS - 1; i > 0; i--) begin
          run_lo[i] = run_lo[i-1];
          run_hi[i] = run_hi[i-1];
        end
        run_lo[0] = count_i;
        run_hi[0] = count_i;
        if (n_runs < RUNS) n_runs++;
      end else begin
        run_hi[0] = count_i;
      end
      last_count = count_i;
      have_count = 1;
    end
  end

  always @(negedge core_clk_i) begin
    if (armed && rst_ni === 1'b1 && have_count && n_count > 16) begin
      n_recv++;
      if (have_core && earlier(core_ts_i, last_core))
        fail($sformatf("core 0 timestamp decreased from %0d to %0d", last_core, core_ts_i));
      if (have_core && core_ts_i != last_core && !held(core_ts_i))
        fail($sformatf("core 0 timestamp %012h is no value the count held", core_ts_i));
      last_core = core_ts_i;
      have_core = 1;
      if (msg_valid_i === 1'b1 && msg_ready_i === 1'b1) begin
        n_msg++;
        if (have_msg && earlier(msg_ts_i, last_msg))
          fail($sformatf(
               "core 0 message timestamp decreased from %0d (type %0d) to %0d (type %0d)",
               last_msg,
               last_type,
               msg_ts_i,
               msg_type_i
               ));
        last_msg  = msg_ts_i;
        last_type = msg_type_i;
        have_msg = 1;
      end
    end
  end

  always @(negedge sys_clk_i) begin
    if (armed && rst_ni === 1'b1 && have_count && n_count > 16) begin
      n_recv++;
      if (have_sys && earlier(sys_ts_i, last_sys))
        fail($sformatf("system timestamp decreased from %0d to %0d", last_sys, sys_ts_i));
      if (have_sys && sys_ts_i != last_sys && !held(sys_ts_i))
        fail($sformatf("system timestamp %012h is no value the count held", sys_ts_i));
      last_sys = sys_ts_i;
      have_sys = 1;
    end
  end
endmodule
