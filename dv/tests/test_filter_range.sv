// test_filter_range: the address ranges at the top level (doc/filter.rst, Address ranges).
// Commit-log kernels under include, exclude and empty ranges whose bounds are the first and
// last instruction of the kernel's inner loop (found in its disassembly, test_filter_inner),
// so that both edges are met at every iteration (on at LO, off after HI with OFF_RANGE), and
// random ranges over the program text; then a directed stream whose straight-line run
// crosses LO and HI in either slot of one cycle. One capture each, on every core.
//   +PROGS=<a,b> (default crc32,fir,sort)
class test_filter_range #(
  int RW = 2
) extends test_filter_inner #(RW);
  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    string progs[$];
    bit [3:0] mask;
    read_cfg();
    mask = all_cores();
    split(arg_str("PROGS", "crc32,fir,sort"), progs);
    foreach (progs[p]) begin
      bit [63:0] lo;
      bit [63:0] hi;
      bit [63:0] tlo;
      bit [63:0] thi;
      inner_loop(progs[p], lo, hi, tlo, thi);
      for (int k = 0; k < 5; k++) begin
        bit [63:0] rl[4] = '{0, 0, 0, 0};
        bit [63:0] rh[4] = '{0, 0, 0, 0};
        bit [31:0] ctrl;
        case (k)
          0: begin  // include the inner loop
            rl[0] = lo;
            rh[0] = hi;
            ctrl = {16'd0, 4'b0000, 4'b0001, 4'hF, 1'b0, 3'b111};
          end
          1: begin  // exclude the inner loop
            rl[1] = lo;
            rh[1] = hi;
            ctrl = {16'd0, 4'b0010, 4'b0010, 4'hF, 1'b0, 3'b111};
          end
          2: begin  // include the text, exclude the loop's first and last instruction
            rl[0] = tlo;
            rh[0] = thi;
            rl[2] = lo;
            rh[2] = lo;
            rl[3] = hi;
            rh[3] = hi;
            ctrl = {16'd0, 4'b1100, 4'b1101, 4'hF, 1'b0, 3'b111};
          end
          3: begin  // an empty include range (LO > HI) and a random one in the text
            rl[0] = hi;
            rh[0] = lo;
            rl[1] = tlo + 64'(4 * $urandom_range(int'((thi - tlo) / 4)));
            rh[1] = rl[1] + 64'(4 * $urandom_range(64));
            ctrl = {16'd0, 4'b0000, 4'b0011, 4'hF, 1'b0, 3'b111};
          end
          default: begin  // two random include ranges and a random exclude range
            for (int r = 0; r < 3; r++) begin
              rl[r] = tlo + 64'(4 * $urandom_range(int'((thi - tlo) / 4)));
              rh[r] = rl[r] + 64'(4 * $urandom_range(48));
            end
            ctrl = {16'd0, 4'b0100, 4'b0111, 4'hF, 1'b0, 3'b111};
          end
        endcase
        ite_filters(mask, ctrl, 2'b00, 64'h0, 64'h0, rl, rh);
        for (int c = 0; c < env.num_cores; c++) begin
          env.load_prog(c, progs[p]);
          env.rt[c].fill_pct = 100;
          env.rt[c].bubble_pct = 0;
        end
        $display("capture: %s, FILT_CTRL %08h, ranges %h..%h %h..%h %h..%h %h..%h", progs[p], ctrl,
                 rl[0], rh[0], rl[1], rh[1], rl[2], rh[2], rl[3], rh[3]);
        capture_filtered(mask, 0, 2048);
      end
    end
    // directed: a 24-instruction straight line repeated, range [a + 20, a + 64]; odd and even
    // lead-ins put the edges in slot 0 and slot 1
    begin
      bit [63:0] rl[4] = '{0, 0, 0, 0};
      bit [63:0] rh[4] = '{0, 0, 0, 0};
      bit [63:0] a = 64'h0000_0000_2000_0000;
      rl[0] = a + 20;
      rh[0] = a + 64;
      ite_filters(mask, {16'd0, 4'b0000, 4'b0001, 4'hF, 1'b0, 3'b111}, 2'b00, 0, 0, rl, rh);
      for (int c = 0; c < env.num_cores; c++) begin
        env.rt[c].clear();
        env.rt[c].fill_pct = 100;
        env.rt[c].bubble_pct = 5;
        for (int i = 0; i < 60; i++) begin
          bit [63:0] pc = a;
          push_seq(c, pc, 23, idl_pkg::PRIV_M);
          env.rt[c].push(pc, idl_pkg::ITYPE_BR_T, idl_pkg::PRIV_M, 8'h00);
        end
      end
      $display("capture: directed range edges");
      capture_filtered(mask, 0, 400);
    end
    ite_filters_reset(mask);
    $display("FIGURE filter_range_off_records %0d", n_off_seen);
    if (n_off_seen == 0) env.fail("no TRACE_OFF in the captures");
  endtask
endclass
