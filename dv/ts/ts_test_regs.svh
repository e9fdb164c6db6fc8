// ts_test_regs: frame 1 (doc/registers.rst): reset values; TS_LOAD_LO and TS_LOAD_HI read
// back with byte strobes; unmapped offsets answer err and change nothing; LOAD with EN set
// and clear at the ack edge; TS_VALUE_LO capturing [47:32] into TS_VALUE_HI across the carry
// into bit 32; writes to the read-only registers ignored (count and capture unchanged);
// TS_CTRL written without byte 0 changes nothing; EN = 0 holds; carries into bit 24 and the
// 48-bit wrap counted by the count checker.
task automatic test_regs();
  logic [31:0] rd;
  logic [31:0] hi0;
  logic        e;
  logic [47:0] v;
  logic [47:0] v2;
  $display("tb_ts: test regs");
  // Reset values
  reg_read(A_CTRL, rd);
  if (rd != 32'h1) fail($sformatf("TS_CTRL reads %h after reset, expected 1 (EN)", rd));
  // LOAD_LO / LOAD_HI read back, byte strobes, HI [15:0] only
  reg_write(A_LOAD_LO, 32'hA5A5_5A5A);
  reg_read(A_LOAD_LO, rd);
  if (rd != 32'hA5A5_5A5A) fail($sformatf("TS_LOAD_LO reads %h", rd));
  reg_write(A_LOAD_LO, 32'h1122_3344, 4'b0100);
  reg_read(A_LOAD_LO, rd);
  if (rd != 32'hA522_5A5A) fail($sformatf("TS_LOAD_LO strobe 0100: reads %h", rd));
  reg_write(A_LOAD_HI, 32'hFFFF_BEEF);
  reg_read(A_LOAD_HI, rd);
  if (rd != 32'h0000_BEEF) fail($sformatf("TS_LOAD_HI reads %h, expected 0000BEEF", rd));
  reg_write(A_LOAD_HI, 32'h0000_1200, 4'b0010);
  reg_read(A_LOAD_HI, rd);
  if (rd != 32'h0000_12EF) fail($sformatf("TS_LOAD_HI strobe 0010: reads %h", rd));
  // Unmapped offsets answer err
  for (int i = 0; i < 4; i++) begin
    logic [11:0] a;
    a = (i == 0) ? 12'h014 : (i == 1) ? 12'h018 : (i == 2) ? 12'h100 : 12'hFFC;
    reg_access(1'b0, a, '0, '0, rd, e);
    if (!e) fail($sformatf("read of unmapped offset %h answered without err", a));
    reg_access(1'b1, a, 32'hFFFF_FFFF, 4'hf, rd, e);
    if (!e) fail($sformatf("write of unmapped offset %h answered without err", a));
    cover_event(EV_UNMAPPED);
  end
  reg_read(A_LOAD_LO, rd);
  if (rd != 32'hA522_5A5A) fail("unmapped write changed TS_LOAD_LO");
  // Running: two reads increase
  read_value(v);
  read_value(v2);
  if (v2 <= v) fail($sformatf("TS_VALUE did not advance: %h then %h", v, v2));
  // TS_CTRL without byte 0 strobed: neither EN nor LOAD is written (the count checker fails
  // on a hold or a jump)
  reg_write(A_CTRL, 32'h0000_0000, 4'b1110);
  reg_write(A_CTRL, 32'hFFFF_FFFE, 4'b1110);
  reg_write(A_CTRL, 32'h0000_0002, 4'b1110);
  cover_event(EV_CTRL_STRB);
  reg_read(A_CTRL, rd);
  if (rd != 32'h1) fail($sformatf("TS_CTRL reads %h after writes without byte 0", rd));
  // LOAD with EN=1 near the 32-bit carry; LO read captures HI
  reg_write(A_LOAD_LO, 32'hFFFF_FFC0);
  reg_write(A_LOAD_HI, 32'h0000_1234);
  write_ctrl(1'b1, 1'b1, 48'h1234_FFFF_FFC0);
  reg_read(A_CTRL, rd);
  if (rd != 32'h1) fail($sformatf("TS_CTRL reads %h after LOAD, expected 1 (LOAD reads 0)", rd));
  read_value(v, 0);
  if (v[47:32] != 16'h1234) fail($sformatf("value %h after load", v));
  // Read LO just before the carry, HI after it: HI must hold the captured 0x1234
  while (gen_ts < 48'h1234_FFFF_FFF0) @(negedge tclk);
  read_value(v, 40);
  if (v[47:32] != 16'h1234) fail($sformatf("HI not captured at the LO read: %h", v));
  if (gen_ts[47:32] != 16'h1235) fail("count did not carry into bit 32");
  cover_event(EV_SPLIT_READ);
  read_value(v, 0);
  if (v[47:32] != 16'h1235) fail($sformatf("value %h after the carry", v));
  // Writes to read-only registers are ignored: the count and the captured TS_VALUE_HI
  reg_read(A_VAL_LO, rd);
  reg_read(A_VAL_HI, hi0);
  reg_access(1'b1, A_VAL_HI, 32'hFFFF_FFFF, 4'hf, rd, e);
  reg_access(1'b1, A_VAL_LO, 32'h0, 4'hf, rd, e);
  cover_event(EV_RO_WRITE);
  reg_read(A_VAL_HI, rd);
  if (rd != hi0) fail($sformatf("write to TS_VALUE_HI changed it: %h, captured %h", rd, hi0));
  read_value(v2, 3);
  if (v2 < v || v2 > v + 48'd200) fail($sformatf("RO write disturbed the count: %h", v2));
  // EN = 0 holds, EN = 1 resumes
  write_ctrl(1'b0, 1'b0);
  read_value(v, 0);
  repeat (50) @(negedge tclk);
  read_value(v2, 5);
  if (v2 != v) fail($sformatf("count moved with EN=0: %h then %h", v, v2));
  // LOAD with EN=0: loads and holds (carry of the 24-bit low half)
  reg_write(A_LOAD_LO, 32'h00FF_FFF8);
  reg_write(A_LOAD_HI, 32'h0000_0000);
  write_ctrl(1'b0, 1'b1, 48'h0000_00FF_FFF8);
  repeat (20) @(negedge tclk);
  read_value(v, 0);
  if (v != 48'h0000_00FF_FFF8) fail($sformatf("LOAD with EN=0 reads %h", v));
  write_ctrl(1'b1, 1'b0);
  repeat (40) @(negedge tclk);  // counts through the 24-bit half boundary (count checker)
  read_value(v, 0);
  if (v < 48'h0000_0100_0000) fail($sformatf("no carry into bit 24: %h", v));
  // Wrap of the 48-bit count
  reg_write(A_LOAD_LO, 32'hFFFF_FFE0);
  reg_write(A_LOAD_HI, 32'h0000_FFFF);
  write_ctrl(1'b1, 1'b1, 48'hFFFF_FFFF_FFE0);
  repeat (80) @(negedge tclk);
  if (gen_ts > 48'd100) fail($sformatf("count did not wrap: %h", gen_ts));
  repeat (200) @(negedge tclk);
  for (int ev = EV_LOAD_RUN; ev <= EV_REQ_HELD; ev++) begin
    if (ev != EV_STOP) require(ev_cnt[ev] > 0, $sformatf("event %0d", ev));
  end
endtask
