// ts_test_stop: stop_i pulses of 1 to 300 trace cycles: the count holds while stop_i is high
// (count checker) and every receiver shows the held value once 5 Td + Tt have passed
// (doc/timestamp.rst, Stop and load); counting resumes when stop_i falls.
task automatic test_stop(int pulses);
  $display("tb_ts: test stop");
  for (int i = 0; i < pulses; i++) begin
    bit [47:0] held;
    int len;
    repeat ($urandom_range(20, 400)) @(negedge tclk);
    stop = 1'b1;
    amb = 2;
    cover_event(EV_STOP);
    len = $urandom_range(1, 300);
    repeat (len) @(negedge tclk);
    held = gen_ts;
    // every receiver shows the held value within 5 Td + Tt of the last count change
    for (int k = 0; k < NDST; k++) begin
      if ((len > 40 || longint'(len) * TT >= lag_hi(k) + TT) && dst_ts[k] != held) begin
        fail($sformatf(
             "receiver %s shows %h, generator stopped at %h %0d cycles ago",
             dst_name(
               k
             ),
             dst_ts[k],
             held,
             len
             ));
      end
    end
    stop = 1'b0;
    amb = 2;
  end
endtask
