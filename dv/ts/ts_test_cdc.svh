// ts_test_cdc: the count runs for long stretches between loads of random values (some just
// below a carry of the 24-bit half, of bit 32 or of the 48-bit count) while every receiver
// is checked on every edge (validity, monotonic, lag, freshness, skew). The slower
// receivers must have skipped counts, as a slow clock does.
task automatic test_cdc(int loads);
  logic [47:0] lv;
  $display("tb_ts: test cdc");
  for (int i = 0; i < loads; i++) begin
    repeat ($urandom_range(5000, 20000)) @(negedge tclk);
    // random load value, sometimes just below a 24-, 32- or 48-bit carry
    case ($urandom_range(
      0, 3
    ))
      0: lv = {16'($urandom), 32'($urandom)};
      1: lv = {24'($urandom), 24'hFFFF00};
      2: lv = {16'($urandom), 32'hFFFF_FF00};
      default: lv = 48'hFFFF_FFFF_F000;
    endcase
    reg_write(A_LOAD_LO, lv[31:0]);
    reg_write(A_LOAD_HI, {16'h0, lv[47:32]});
    write_ctrl(1'b1, 1'b1, lv);
  end
  repeat (20000) @(negedge tclk);
  require(n_skips[DK_SLOW] > 0, "slower receiver skipping counts");
  require(ev_cnt[EV_LOAD_RUN] > 0, "load while counting");
endtask
