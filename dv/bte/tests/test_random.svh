// test_random: everything at once on fixed seeds: random knobs, mode changes, flushes through
// the interface and the register, idle phases (the clock gate closes and opens), error
// responses, backpressure on the message link.
task automatic test_random();
  for (int ep = 0; ep < 3; ep++) begin
    start_epoch();
    ag.len_max = $urandom_range(0, 40);
    ag.id_bits = $urandom_range(1, 8);
    ag.ooo = $urandom_range(0, 1);
    ag.interleave = $urandom_range(0, 1);
    ag.idle_pct = $urandom_range(20, 80);
    ag.err_pct = $urandom_range(0, 20);
    ag.w_first_pct = $urandom_range(0, 60);
    ag.lock_pct = $urandom_range(0, 10);
    ag.idle_payload = axi_tap_agent::idle_payload_e'($urandom_range(0, 2));
    ready_pct = $urandom_range(70, 100);
    set_idle_close($urandom_range(8, 200));
    enable(3'($urandom_range(BMODE_FC, BMODE_MT)), 1);
    ag.start(300 * scale);
    for (int i = 0; i < 10 && !ag.all_done(); i++) begin
      wait_cycles($urandom_range(50, 400));
      case ($urandom_range(
        0, 3
      ))
        0: set_mode(3'($urandom_range(BMODE_FC, BMODE_MT)), 1);
        1: do_flush($urandom_range(0, 1));
        2: reg_flush($urandom_range(0, 1));
        default: ;
      endcase
    end
    ag.wait_done();
    finish();
  end
endtask
