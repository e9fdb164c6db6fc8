// test_filter_ss: start and stop points at the top level (doc/filter.rst, Start and stop
// points; Cases). A loop of eight instructions at a repeated 150 times per core, with holes
// in the retirement (fill and bubble percentages) so that two neighbouring instructions come
// in one cycle in either slot order; one capture per case, every core: start only, stop only,
// START == STOP, start then stop on neighbours, stop then start on neighbours (an off/on pair
// with no instruction between), start at the loop's branch, and a case with an exception
// inside the loop (the trap slot between the points).
class test_filter_ss #(
  int RW = 2
) extends test_filter_base #(RW);
  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    int st[7] = '{8, -1, 12, 8, 12, 28, 16};
    int sp[7] = '{-1, 20, 12, 12, 8, 4, 12};
    bit [63:0] z[4] = '{0, 0, 0, 0};
    bit [63:0] a = 64'h0000_0000_3000_0000;
    bit [3:0] mask;
    read_cfg();
    mask = all_cores();
    for (int k = 0; k < 7; k++) begin
      ite_filters(mask, 32'h0000_00F7, {(sp[k] >= 0), (st[k] >= 0)},
                  a + 64'((st[k] >= 0) ? st[k] : 0), a + 64'((sp[k] >= 0) ? sp[k] : 0), z, z);
      for (int c = 0; c < env.num_cores; c++) begin
        env.rt[c].clear();
        // From case 2 on every iteration is a segment of its own: SYNC_START, TRACE_OFF and
        // SYNC_END, three messages (37 bytes) per 8 instructions. At a fill of 70 % that is
        // more than 4 bytes per cycle, above what the 32-bit funnel of the smallest
        // configuration carries, and the encoder overflows as specified. At 35 % the
        // segments fit every configuration.
        env.rt[c].fill_pct = (k >= 2) ? 35 : 70;
        env.rt[c].bubble_pct = 15;
        for (int i = 0; i < 150; i++) begin
          bit [63:0] pc = a;
          if (k == 6 && i % 5 == 2) begin
            push_seq(c, pc, 3, idl_pkg::PRIV_M);
            push_trap(c, pc, idl_pkg::PRIV_M, 64'h0000_0000_3000_8000, idl_pkg::PRIV_M, 4, 8'h0B);
            push_seq(c, pc, 3, idl_pkg::PRIV_M);
          end else begin
            push_seq(c, pc, 7, idl_pkg::PRIV_M);
          end
          env.rt[c].push(pc, idl_pkg::ITYPE_BR_T, idl_pkg::PRIV_M, 8'h00);
        end
        // leave the loop so that a stop point at the end is not the last instruction
        begin
          bit [63:0] pc = a + 64'h100;
          push_seq(c, pc, 6, idl_pkg::PRIV_M);
        end
      end
      $display("capture: start %0d stop %0d", st[k], sp[k]);
      // the sink is read between pieces of 400 events: a trace of one-instruction segments
      // is larger than the smallest sink
      capture_filtered(mask, 0, 400);
    end
    ite_filters_reset(mask);
    $display("FIGURE filter_ss_off_records %0d", n_off_seen);
    if (n_off_seen == 0) env.fail("no TRACE_OFF in the captures");
  endtask
endclass
