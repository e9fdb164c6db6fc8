// test_filter_priv: the privilege filter at the top level (doc/filter.rst, Privilege; Cases:
// trap into M with M excluded, trap from an excluded region into a traced handler). The trap
// programs (U code trapping into M handlers, mret back) under each privilege mask, one
// capture each on every core; then directed streams: U code with exceptions into a 12-
// instruction M handler under mask U only (off at the handler's first instruction with the
// pending trap as TRAP nh = 7 and OFF_PRIV, on at the return with PRIV(U)), and under mask M
// only (the trap slot not traced, the handler an on point).
//   +PROGS=<a,b> (default trap_priv,trap_ecall), +MASKS=<hex digits> (default 1,4,5,3)
class test_filter_priv #(
  int RW = 2
) extends test_filter_base #(RW);
  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    string progs[$];
    string ms[$];
    bit [3:0] mask;
    bit [63:0] z[4] = '{0, 0, 0, 0};
    read_cfg();
    mask = all_cores();
    split(arg_str("PROGS", "trap_priv,trap_ecall"), progs);
    split(arg_str("MASKS", "1,4,5,3"), ms);
    foreach (progs[p])
      foreach (ms[k]) begin
        bit [2:0] pm = 3'(ms[k].atohex());
        ite_filters(mask, {24'h0, 4'hF, 1'b0, pm}, 2'b00, 64'h0, 64'h0, z, z);
        for (int c = 0; c < env.num_cores; c++) begin
          env.load_prog(c, progs[p]);
          env.rt[c].fill_pct = 100;
          env.rt[c].bubble_pct = 10;
        end
        $display("capture: %s, privilege mask %03b", progs[p], pm);
        capture_filtered(mask, 0, 1024);
      end
    // directed: exceptions from U into M
    for (int d = 0; d < 2; d++) begin
      bit [2:0] pm = (d == 0) ? 3'b001 : 3'b100;
      ite_filters(mask, {24'h0, 4'hF, 1'b0, pm}, 2'b00, 64'h0, 64'h0, z, z);
      for (int c = 0; c < env.num_cores; c++) begin
        bit [63:0] pc = 64'h0000_0000_1000_0000 + 64'(c) * 64'h10_0000;
        env.rt[c].clear();
        env.rt[c].fill_pct = 100;
        env.rt[c].bubble_pct = 0;
        for (int i = 0; i < 40; i++) begin
          push_seq(c, pc, 1 + (i % 3), idl_pkg::PRIV_U);
          push_trap(c, pc, idl_pkg::PRIV_U, 64'h0000_0000_8000_0100, idl_pkg::PRIV_M, 12, 8'h08);
        end
        push_seq(c, pc, 4, idl_pkg::PRIV_U);
      end
      $display("capture: directed traps from U into M, privilege mask %03b", pm);
      capture_filtered(mask, 0, 400);
    end
    ite_filters_reset(mask);
    $display("FIGURE filter_priv_off_records %0d", n_off_seen);
    if (n_off_seen == 0) env.fail("no TRACE_OFF in the captures");
  endtask
endclass
