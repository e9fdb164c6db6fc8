// test_filt_regs: the filter registers of frame 16 + i (doc/registers.rst): reset values,
// the live ITE_FILT_CTRL read back as written (reserved bits 0), the quasi-static registers
// answering PSLVERR and keeping their value while ITE_CTRL.EN reads 1, writable while it
// reads 0; then a short trace with the registers at reset, checked against release 1.
task automatic test_filt_regs();
  logic [31:0] d;
  bit e;
  logic [FRAME_OFS_W-1:0] qs[$];
  // the registers are not written before the reset values are read
  filt_used = 0;
  reset_filters();
  start_epoch(64, 16, 64'h0000_0000_4000_0000, 0, 1);
  filt_used = 1;
  reg_read(ITE_FILT_CTRL, d);
  if (d !== 32'h0000_00F7) fail($sformatf("ITE_FILT_CTRL reset %08h, expected 000000F7", d));
  reg_read(ITE_SS_CTRL, d);
  if (d !== 32'h0) fail($sformatf("ITE_SS_CTRL reset %08h, expected 0", d));
  reg_read(ITE_OFF_COUNT, d);
  if (d !== 32'h0) fail($sformatf("ITE_OFF_COUNT reset %08h, expected 0", d));
  for (logic [FRAME_OFS_W-1:0] o = 12'h030; o <= 12'h07C; o += 4) begin
    reg_read(o, d);
    if (d !== 32'h0) fail($sformatf("offset %03h reset %08h, expected 0", o, d));
    qs.push_back(o);
  end
  qs.push_back(ITE_SS_CTRL);
  // quasi-static: PSLVERR while enabled, value kept
  foreach (qs[i]) begin
    reg_access_err(1'b1, qs[i], 32'hFFFF_FFFF, d, e);
    if (!e) fail($sformatf("write to quasi-static offset %03h while enabled: no PSLVERR", qs[i]));
    reg_read(qs[i], d);
    if (d !== 32'h0) fail($sformatf("offset %03h changed by a refused write (%08h)", qs[i], d));
  end
  // live: written while enabled, read back with the reserved bits 0
  filt_live(32'hFFFF_FFFF);
  reg_read(ITE_FILT_CTRL, d);
  if (d !== 32'h0000_FFF7) fail($sformatf("ITE_FILT_CTRL reads %08h after FFFFFFFF", d));
  filt_live(32'h0000_00F7);
  // writable while disabled
  set_enable(0);
  reg_write(ITE_START_L, 32'h1234_5678);
  reg_read(ITE_START_L, d);
  if (d !== 32'h1234_5678) fail($sformatf("ITE_START_L reads %08h while disabled", d));
  reg_write(ITE_SS_CTRL, 32'hFFFF_FFFF);
  reg_read(ITE_SS_CTRL, d);
  if (d !== 32'h3) fail($sformatf("ITE_SS_CTRL reads %08h after FFFFFFFF", d));
  reg_write(ITE_SS_CTRL, 32'h0);
  reg_write(ITE_START_L, 32'h0);
  set_enable(1);
  quiet = 0;
  run_random(3000 * scale);
  end_epoch();
  filt_used = 0;
endtask
