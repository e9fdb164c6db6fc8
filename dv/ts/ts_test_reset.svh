// ts_test_reset: resets under running clocks: the generator alone (after a load and with EN
// cleared: it restarts from 0 with EN set), one receiver alone, and the generator with three
// receivers together. Receivers never decrease after their own reset while the generator
// runs on.
task automatic test_reset(int rounds);
  logic [31:0] rd;
  logic [47:0] v;
  $display("tb_ts: test reset");
  for (int i = 0; i < rounds; i++) begin
    repeat ($urandom_range(50, 3000)) @(negedge tclk);
    case ($urandom_range(
      0, 2
    ))
      0: begin
        // load, then reset the generator while everything runs
        reg_write(A_LOAD_LO, $urandom);
        reg_write(A_LOAD_HI, $urandom);
        write_ctrl(1'b0, 1'b0);
        gen_reset($urandom_range(1, 20));
        cover_event(EV_GEN_RESET);
        @(negedge tclk);
        if (gen_ts > 48'd4) fail($sformatf("count %h just after reset, expected from 0", gen_ts));
        reg_read(A_CTRL, rd);
        if (rd != 32'h1) fail($sformatf("TS_CTRL reads %h after reset", rd));
        read_value(v, 0);
        if (v > 48'd100) fail($sformatf("count %h soon after reset", v));
      end
      1: begin
        int k;
        k = $urandom_range(0, NDST - 1);
        dst_reset(k, $urandom_range(1, 10));
        cover_event(EV_RX_RESET);
      end
      default: begin
        fork
          gen_reset($urandom_range(1, 30));
          dst_reset(DK_CORE, $urandom_range(1, 10));
          dst_reset(DK_SLOW, $urandom_range(1, 10));
          dst_reset(DK_FAST, $urandom_range(1, 40));
        join
        cover_event(EV_BOTH_RESET);
      end
    endcase
  end
  repeat (2000) @(negedge tclk);
  require(ev_cnt[EV_GEN_RESET] > 0, "generator reset");
  require(ev_cnt[EV_RX_RESET] > 0, "receiver reset");
  require(ev_cnt[EV_BOTH_RESET] > 0, "generator and receivers reset together");
endtask
