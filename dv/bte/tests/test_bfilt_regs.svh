// test_bfilt_regs: the filter registers of frame 20 + j (doc/registers.rst): reset values,
// writable fields with the mode off (reserved bits read 0), PSLVERR and no change while a
// mode is requested; then an epoch with the registers at reset: the SYNC flag f is 0 and the
// stream is release 1's (the model checks it).
task automatic test_bfilt_regs();
  logic [31:0] d;
  longint ea;
  logic [FRAME_OFS_W-1:0] o;
  start_epoch();
  for (o = 12'h044; o <= 12'h06C; o += 4) begin
    reg_read(o, d);
    if (d !== 32'h0) fail($sformatf("offset %03h reset %08h, expected 0", o, d));
  end
  reg_write(BTE_FILT_CTRL, 32'hFFFF_FFFF, ea);
  reg_read(BTE_FILT_CTRL, d);
  if (d !== 32'h0000_0707) fail($sformatf("BTE_FILT_CTRL reads %08h after FFFFFFFF", d));
  reg_write(BTE_PROT_FILT, 32'hFFFF_FFFF, ea);
  reg_read(BTE_PROT_FILT, d);
  if (d !== 32'h0000_0707) fail($sformatf("BTE_PROT_FILT reads %08h after FFFFFFFF", d));
  reg_write(BTE_RANGE_LO_L + 12'h4, 32'hFFFF_FFFF, ea);
  reg_read(BTE_RANGE_LO_L + 12'h4, d);
  if (d !== 32'h0000_00FF) fail($sformatf("BTE_RANGE_LO_H(0) reads %08h after FFFFFFFF", d));
  begin
    bit [39:0] z[2] = '{40'h0, 40'h0};
    set_addr_filt(32'h0, 32'h0, z, z);
  end
  enable(BMODE_FC, 1);
  for (o = 12'h044; o <= 12'h06C; o += 4) begin
    logic [31:0] r0;
    logic [31:0] r1;
    if (o == BTE_FILT_COUNT) continue;
    reg_read(o, r0);
    @(posedge clk);
    reg_if.req <= 1'b1;
    reg_if.we <= 1'b1;
    reg_if.addr <= o;
    reg_if.wdata <= 32'h0000_0101;
    reg_if.wstrb <= 4'hF;
    do @(posedge clk); while (reg_if.ack !== 1'b1);
    if (reg_if.err !== 1'b1)
      fail($sformatf("write to offset %03h with a mode enabled: no PSLVERR", o));
    reg_if.req <= 1'b0;
    reg_if.we <= 1'b0;
    reg_read(o, r1);
    if (r1 !== r0) fail($sformatf("offset %03h changed by a refused write", o));
  end
  ag.start(200 * scale);
  ag.wait_done();
  finish();
  check_filt_regs();
endtask
