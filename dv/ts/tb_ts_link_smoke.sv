// tb_ts_link_smoke: smoke bench of the cross-die timestamp link (not a test of
//   record): a leader and a follower idl_ts_gen (TS_LINK = 1), each with an idl_ts_sync at
//   450 MHz. Phase 1: one trace clock, no wire delay, both counts equal: the first offset
//   must be 0 and the follower locks on its second frame. Phase 2: the follower clock
//   200 ppm slow, the follower loaded far behind, a wire delay of LINK_DLY ps compensated by
//   TSL_LATENCY: it steps forward, locks, and stays within the accuracy bound; the
//   receivers' values never decrease. Phase 3: the follower loaded 300 ahead: loss of lock by the offset, pause, relock;
//   then the leader off: missing frames, loss of lock.
//   Also CRC-16/CCITT-FALSE of "123456789" (0x29B1) through the package function.
module tb_ts_link_smoke;
  timeunit 1ps; timeprecision 1ps;
  import idl_pkg::*;
  import idl_ts_link_pkg::*;

  localparam int LINK_DLY = 7300;  // ps of wire delay (2.92 cycles)

  logic lclk = 1'b0;
  logic fclk = 1'b0;
  logic rclk = 1'b0;
  logic rst_n = 1'b0;
  int   fhalf = 1250;  // follower half period, ps (changed by phase 2)
  real  fhalf_r = 1250.0;

  initial forever #1250 lclk = ~lclk;
  initial begin
    forever begin
      #(fhalf_r) fclk = ~fclk;
    end
  end
  initial forever #1111 rclk = ~rclk;

  idl_reg_if #(.AW(FRAME_OFS_W)) lregs ();
  idl_reg_if #(.AW(FRAME_OFS_W)) fregs ();

  logic [TS_W-1:0] lts, fts, lgray, fgray, lrx, frx;
  logic ljump, fjump, lstb, ldat, fstb, fdat, lloss, floss;
  logic wstb, wdat;  // leader outputs after the wire delay

  always @(lstb) wstb <= #(LINK_DLY) lstb;
  always @(ldat) wdat <= #(LINK_DLY + 300) ldat;

  idl_ts_gen #(
    .TS_LINK(1)
  ) u_lead (
    .clk_i(lclk),
    .rst_ni(rst_n),
    .regs(lregs),
    .stop_i(1'b0),
    .wake_i(1'b0),
    .ts_o(lts),
    .ts_gray_o(lgray),
    .ts_jump_o(ljump),
    .link_strobe_o(lstb),
    .link_data_o(ldat),
    .link_strobe_i(1'b0),
    .link_data_i(1'b0),
    .lock_loss_o(lloss)
  );
  idl_ts_gen #(
    .TS_LINK(1)
  ) u_foll (
    .clk_i(fclk),
    .rst_ni(rst_n),
    .regs(fregs),
    .stop_i(1'b0),
    .wake_i(1'b0),
    .ts_o(fts),
    .ts_gray_o(fgray),
    .ts_jump_o(fjump),
    .link_strobe_o(fstb),
    .link_data_o(fdat),
    .link_strobe_i(wstb),
    .link_data_i(wdat),
    .lock_loss_o(floss)
  );
  idl_ts_sync u_lrx (
    .clk_i(rclk),
    .rst_ni(rst_n),
    .ts_gray_i(lgray),
    .ts_jump_i(ljump),
    .ts_o(lrx)
  );
  idl_ts_sync u_frx (
    .clk_i(rclk),
    .rst_ni(rst_n),
    .ts_gray_i(fgray),
    .ts_jump_i(fjump),
    .ts_o(frx)
  );

  int errors = 0;
  task automatic fail(string s);
    $display("tb_ts_link_smoke: FAIL %s at %0t", s, $time);
    errors++;
  endtask

  task automatic acc(ref logic clk, input bit lead, input bit we, input logic [11:0] a,
                     input logic [31:0] wd, output logic [31:0] rd);
    if (lead) begin
      @(negedge lclk);
      lregs.req = 1;
      lregs.we = we;
      lregs.addr = a;
      lregs.wdata = wd;
      lregs.wstrb = 4'hf;
      do @(negedge lclk); while (!lregs.ack);
      rd = lregs.rdata;
      lregs.req = 0;
    end else begin
      @(negedge fclk);
      fregs.req = 1;
      fregs.we = we;
      fregs.addr = a;
      fregs.wdata = wd;
      fregs.wstrb = 4'hf;
      do @(negedge fclk); while (!fregs.ack);
      rd = fregs.rdata;
      fregs.req = 0;
    end
  endtask
  task automatic wr(bit lead, logic [11:0] a, logic [31:0] d);
    logic [31:0] r;
    acc(lclk, lead, 1, a, d, r);
  endtask
  task automatic rdr(bit lead, logic [11:0] a, output logic [31:0] r);
    acc(lclk, lead, 0, a, 0, r);
  endtask

  // Receivers never decrease (outside the loads of phases 2 and 3, which move the follower).
  logic [TS_W-1:0] lrx_prev, frx_prev;
  bit chk_rx = 0;
  always @(posedge rclk) begin
    if (chk_rx && rst_n) begin
      if (lrx < lrx_prev) fail($sformatf("leader receiver decreased %h -> %h", lrx_prev, lrx));
      if (frx < frx_prev) fail($sformatf("follower receiver decreased %h -> %h", frx_prev, frx));
    end
    lrx_prev <= lrx;
    frx_prev <= frx;
  end

  // follower count minus leader count, sampled at leader edges (both sampled at one instant)
  longint diff_max = 0;
  bit chk_acc = 0;
  always @(posedge lclk) begin
    longint d;
    #1;
    d = longint'(fts) - longint'(lts);
    if (chk_acc) begin
      if (d < 0) d = -d;
      if (d > diff_max) diff_max = d;
    end
  end

  initial begin
    logic [31:0] r;
    logic [15:0] crc;
    logic loss_before;
    string s = "123456789";
    crc = CRC_INIT;
    for (int i = 0; i < 9; i++) for (int b = 7; b >= 0; b--) crc = crc_step(crc, s[i][b]);
    if (crc != 16'h29B1) fail($sformatf("CRC check value %h", crc));
    lregs.req = 0;
    fregs.req = 0;
    repeat (4) @(posedge lclk);
    rst_n = 1;
    repeat (4) @(posedge lclk);
    chk_rx = 1;
    // ---- phase 1: same clock, no delay (wire delay off: force), counts equal
    force wstb = lstb;
    force wdat = ldat;
    wr(1, OFS_TSL_PERIOD, 1024);
    wr(0, OFS_TSL_PERIOD, 1024);
    // both MODE writes take effect at the same edge would need one host; the counts are
    // equal regardless (same reset, same clock), so only the link state timing differs
    wr(0, OFS_TSL_CTRL, 2);
    wr(1, OFS_TSL_CTRL, 1);
    repeat (2 * 1024 + 700) @(posedge lclk);
    rdr(0, OFS_TSL_OFFSET, r);
    if (r != 0) fail($sformatf("phase 1: TSL_OFFSET %h, expected 0", r));
    rdr(0, OFS_TSL_STATUS, r);
    if (r[1:0] != 2'd3) fail($sformatf("phase 1: not locked after two frames: %h", r));
    rdr(0, OFS_TSL_GOOD, r);
    $display("tb_ts_link_smoke: phase 1 good frames %0d", r);
    if (fts != lts) fail("phase 1: counts differ");
    // ---- phase 2: 200 ppm slow follower, wire delay, loaded far behind
    release wstb;
    release wdat;
    fhalf_r = 1250.25;  // 200 ppm
    wr(0, OFS_TSL_LATENCY, 3);  // 7.3 ns = 2.92 cycles
    chk_rx = 0;
    wr(0, 12'h00C, 32'h0000_1000);
    wr(0, 12'h010, 32'h0);
    wr(0, 12'h000, 32'h3);  // EN | LOAD
    repeat (40) @(posedge rclk);
    chk_rx = 1;
    // locked when loaded: that frame loses the lock (offset), the next two relock
    repeat (4 * 1024 + 700) @(posedge lclk);
    rdr(0, OFS_TSL_STATUS, r);
    if (r[1:0] != 2'd3 || r[11:10] != 2'd2 || !r[8]) fail($sformatf("phase 2: status %h", r));
    wr(0, OFS_TSL_STATUS, 32'h100);  // LOSS is W1C
    rdr(0, OFS_TSL_STATUS, r);
    if (r[8]) fail("phase 2: LOSS not cleared");
    chk_acc = 1;
    repeat (20 * 1024) @(posedge lclk);
    chk_acc = 0;
    $display("tb_ts_link_smoke: phase 2 largest |follower - leader| %0d cycles", diff_max);
    if (diff_max > 3) fail("phase 2: accuracy");
    rdr(0, OFS_TSL_STATUS, r);
    if (r[1:0] != 2'd3 || r[8]) fail($sformatf("phase 2: status %h", r));
    rdr(0, OFS_TSL_CRC_ERR, r);
    if (r != 0) fail($sformatf("phase 2: CRC errors %0d", r));
    // ---- phase 3: follower ahead by 300: pause, loss of lock (offset), relock
    loss_before = floss;
    chk_rx = 0;
    wr(0, 12'h00C, fts[31:0] + 32'd300);
    wr(0, 12'h010, 32'(fts[47:32]));
    wr(0, 12'h000, 32'h3);
    repeat (40) @(posedge rclk);
    chk_rx = 1;
    repeat (4 * 1024 + 700) @(posedge lclk);
    rdr(0, OFS_TSL_STATUS, r);
    $display("tb_ts_link_smoke: phase 3 status %h", r);
    if (r[1:0] != 2'd3 || !r[8] || r[11:10] != 2'd2) fail($sformatf("phase 3: status %h", r));
    if (floss == loss_before) fail("phase 3: no loss toggle");
    chk_acc = 1;
    diff_max = 0;
    repeat (4 * 1024) @(posedge lclk);
    $display("tb_ts_link_smoke: phase 3 largest |follower - leader| %0d cycles", diff_max);
    if (diff_max > 3) fail("phase 3: accuracy");
    // ---- missing frames: the leader off
    wr(1, OFS_TSL_CTRL, 0);
    repeat (4 * 1024) @(posedge lclk);
    rdr(0, OFS_TSL_STATUS, r);
    if (r[1:0] != 2'd1 || r[11:10] != 2'd1) fail($sformatf("missing: status %h", r));
    rdr(0, OFS_TSL_LOST, r);
    $display("tb_ts_link_smoke: missing frames %0d", r);
    if (r < 2) fail("missing: TSL_LOST");
    if (errors == 0) $display("tb_ts_link_smoke: PASS");
    $finish;
  end

  initial begin
    #(64'd200_000_000);
    fail("watchdog");
    $finish;
  end

endmodule
