// test_flushbusy: ITE_FLUSH[0] reads 1 from a register flush's write while its last message
// waits for the held output, and 0 once that message was accepted. A register flush and an
// interface flush overlap, in either order, each requested while the other's message waits:
// they give one flush message each, in request order (each flush entry is written at its
// request: the buffer has room), and flush.done answers the interface request only. With
// and without SYNC on each side.
task automatic test_flushbusy();
  logic [31:0] d;
  int done0;
  start_epoch($urandom_range(300, 50), 1000, 64'h0000_0000_0060_0000);
  stim.p_trap = 5;
  for (int i = 0; i < 16; i++) begin
    bit sync_r;
    bit sync_i;
    sync_r = i[1];
    sync_i = i[2];
    ready_pct = 100;
    wait_cycles($urandom_range(200, 50));
    // records in the open message, retirement quiet, output held
    quiet = 1;
    wait_cycles(20);
    ready_pct = 0;
    wait_cycles(2);
    done0 = n_done;
    if (!i[0]) begin
      // register flush first, the interface flush while it waits
      model.flush(sync_r);
      reg_write(ITE_FLUSH, {30'd0, sync_r, 1'b1});
      reg_read(ITE_FLUSH, d);
      if (d[0] !== 1'b1) fail("ITE_FLUSH[0] not set while the register flush waits");
      fl_cmd_sync = sync_i;
      fl_cmd = 1;
      wait_cycles(12);
      reg_read(ITE_FLUSH, d);
      if (d[0] !== 1'b1) fail("ITE_FLUSH[0] cleared while the flush message waits");
      ready_pct = 100;
      while (fl_cmd) @(negedge clk);
      wait_reg_flush_done();
    end else begin
      // interface flush first, the register flush while it waits
      fl_cmd_sync = sync_i;
      fl_cmd = 1;
      while (fl_state != 3) @(negedge clk);
      wait_cycles(3);
      model.flush(sync_r);
      reg_write(ITE_FLUSH, {30'd0, sync_r, 1'b1});
      reg_read(ITE_FLUSH, d);
      if (d[0] !== 1'b1) fail("ITE_FLUSH[0] not set while the register flush waits");
      wait_cycles(12);
      if (!fl_cmd) fail("flush.done while the output is held");
      ready_pct = 100;
      while (fl_cmd) @(negedge clk);
      wait_reg_flush_done();
    end
    if (n_done != done0 + 1)
      fail($sformatf("%0d flush.done pulses for one interface flush", n_done - done0));
    wait_cycles(20);
    if (model.flushes_outstanding() != 0)
      fail($sformatf("%0d flush requests without their flush message", model.flushes_outstanding()
           ));
    quiet = 0;
  end
  end_epoch();
endtask
