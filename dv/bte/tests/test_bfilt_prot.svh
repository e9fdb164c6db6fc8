// test_bfilt_prot: the AxPROT filter (doc/filter.rst, Bus encoder: conditions): every care
// mask with a random value, 64 control tuples so that every AxPROT value occurs, in FC and
// MT modes, alone and with an address range.
task automatic test_bfilt_prot();
  for (int ep = 0; ep < 8; ep++) begin
    bit [39:0] lo[2] = '{40'h0, 40'h0};
    bit [39:0] hi[2] = '{40'h0, 40'h0};
    bit [31:0] ctrl = '0;
    start_epoch();
    ag.ctrl_pool = 64;
    ag.addr_mask = 40'hFFFF;
    if (ep >= 6) begin
      lo[0] = 40'h4000;
      hi[0] = 40'hBFFF;
      ctrl[2:0] = 3'b011;
    end
    set_addr_filt(ctrl, {21'd0, 3'((ep % 7) + 1), 5'd0, 3'($urandom())}, lo, hi);
    enable((ep % 2) ? BMODE_MT : BMODE_FC, 1);
    ag.start(250 * scale);
    ag.wait_done();
    finish(0);
    compare_decoded(0);
    check_filt_regs();
  end
endtask
