// test_bfilt_worder: write data before its address with the filter in effect (doc/filter.rst,
// Write data before its address): most writes send data first (part of the burst or all of
// it before the AW), in FC and BC (cycle-timing modes: a removed beat shows as W with VALID
// low) and BT; more transactions than the tracker holds (untracked: address only, no beat);
// early ends of the burst by long data stalls.
task automatic test_bfilt_worder();
  for (int ep = 0; ep < 4; ep++) begin
    bit [39:0] lo[2] = '{40'h0000, 40'h8000};
    bit [39:0] hi[2] = '{40'h7FFF, 40'h8FFF};
    start_epoch();
    ag.addr_mask = 40'hFFFF;
    ag.w_first_pct = 80;
    ag.aw_stall_pct = 40;
    ag.awready_stall_pct = 40;
    if (ep >= 2) begin
      ag.max_rd = MAX_OUTSTANDING + 4;
      ag.max_wr = MAX_OUTSTANDING + 4;
      ag.resp_dly_min = 20;
      ag.resp_dly_max = 60;
    end
    // range 0 includes AW and AR in the low half, range 1 excludes writes in 0x8000-0x8FFF
    set_addr_filt({21'd0, 3'b101, 5'd0, 3'b011}, 32'h0, lo, hi);
    enable((ep == 0) ? BMODE_FC : (ep == 1) ? BMODE_BC : BMODE_BT, 1);
    ag.start(300 * scale);
    ag.wait_done();
    finish(0);
    compare_decoded(0);
    check_filt_regs();
  end
endtask
