// fifo_async_sb: scoreboard of the dual-clock FIFO test: an in-order queue model.
// The write monitor pushes every word accepted at a write edge; the read monitor checks every
// word taken at a read edge against the oldest word pushed. A take with no word in the model
// (underflow or a stale word) and a data mismatch are errors. clear() drops the model's
// words at a reset, when the FIFO discards them.
class fifo_async_sb #(
  parameter int unsigned W = 16  // word width
);
  logic [W-1:0] q[$];       // words written and not yet read, oldest first
  int unsigned  n_push;     // words pushed since the start
  int unsigned  n_pop;      // words checked since the start
  int unsigned  n_err;      // mismatches and underflows
  string        first_err;  // description of the first error

  function new();
    n_push = 0;
    n_pop  = 0;
    n_err  = 0;
  endfunction

  function void push(logic [W-1:0] data);
    q.push_back(data);
    n_push++;
  endfunction

  // Returns 1 when the word taken matches the model.
  function bit pop_check(logic [W-1:0] data, string where);
    logic [W-1:0] exp;
    if (q.size() == 0) begin
      error($sformatf("%s: word %h read with no word written (underflow or stale word)", where, data
            ));
      return 0;
    end
    exp = q.pop_front();
    n_pop++;
    if (data !== exp) begin
      error($sformatf("%s: read %h, expected %h (word %0d)", where, data, exp, n_pop - 1));
      return 0;
    end
    return 1;
  endfunction

  function void error(string msg);
    if (n_err == 0) first_err = msg;
    n_err++;
    $display("SB ERROR: %s", msg);
  endfunction

  function int unsigned size();
    return q.size();
  endfunction

  function void clear();
    q.delete();
  endfunction
endclass
