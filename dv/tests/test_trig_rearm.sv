class test_trig_rearm #(
  int RW = 2
) extends test_trig_base #(RW);
  function new(dts_env#(RW) env, string name);
    super.new(env, name);
  endfunction
endclass
