// test_narrow: narrow beats, random strobes, unaligned starts, and a high share of FIXED and
// WRAP bursts, with data capture on: strobe bytes, data differences and address differences
// of every size.
task automatic test_narrow();
  bit [2:0] modes[2] = '{BMODE_FT, BMODE_BC};
  foreach (modes[p]) begin
    start_epoch();
    ag.narrow_pct = 60;
    ag.strb_pct = 60;
    ag.unaligned_pct = 30;
    ag.fixed_pct = 25;
    ag.wrap_pct = 35;
    ag.pattern = (p == 0) ? axi_tap_agent::PAT_COUNT : axi_tap_agent::PAT_RANDOM;
    ag.ctrl_pool = 40;
    enable(modes[p], 1);
    ag.run(250 * scale);
    finish();
  end
endtask
