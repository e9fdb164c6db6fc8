// auth_rng: random-number source of the SoC on auth_soc_if (doc/auth.rst, Ports: a 64-bit
// value is taken in a cycle with both rng_valid_i and rng_ready_o high).
// Knobs: avail = 0 keeps rng_valid low (no fresh value; a value offered and not yet taken is
// withdrawn at the next edge); dly_max: before each offer valid stays
// low for 0..dly_max cycles; repeat_pct: probability (0..100) that the next value offered
// equals the last value taken (the block must discard it); push() queues given values, offered
// before random ones. While avail is 1 a value offered is held until taken.
// Records: taken[$] every value taken and tk_cycle[$] the system cycle of each take (count of
//   this driver's clock edges since run()); n_offered_repeats values offered equal to the last
//   take. Outputs driven with nonblocking assignments after a rising edge; the handshake is
//   sampled at the edge.
class auth_rng;
  virtual auth_soc_if vif;
  bit                 avail = 1;
  int unsigned        dly_max = 4;
  int unsigned        repeat_pct = 0;
  bit [63:0]          queued[$];
  bit [63:0]          taken[$];
  longint unsigned    tk_cycle[$];
  longint unsigned    cycle;
  int unsigned        n_offered_repeats;
  protected bit [31:0] st;

  function new(virtual auth_soc_if v, int unsigned seed);
    vif = v;
    st = (seed == 0) ? 32'h2545_F491 : seed * 32'h9E37_79B9 + 1;
    if (st == 0) st = 1;
  endfunction

  function int unsigned rand32();
    st ^= st << 13;
    st ^= st >> 17;
    st ^= st << 5;
    return st;
  endfunction

  function void push(bit [63:0] v);
    queued.push_back(v);
  endfunction

  function bit [63:0] next_value();
    if (queued.size() != 0) return queued.pop_front();
    if (taken.size() != 0 && (rand32() % 100) < repeat_pct) begin
      n_offered_repeats++;
      return taken[$];
    end
    return {rand32(), rand32()};
  endfunction

  task run();
    int unsigned wait_n;
    vif.rng_valid <= 1'b0;
    vif.rng_data  <= '0;
    wait_n = 0;
    cycle = 0;
    forever begin
      @(posedge vif.clk);
      cycle++;
      if (vif.rng_valid === 1'b1 && vif.rng_ready === 1'b1) begin
        taken.push_back(vif.rng_data);
        tk_cycle.push_back(cycle);
        vif.rng_valid <= 1'b0;
        wait_n = rand32() % (dly_max + 1);
      end else if (vif.rng_valid === 1'b1 && !avail) begin
        vif.rng_valid <= 1'b0;
      end else if (vif.rng_valid !== 1'b1) begin
        if (wait_n != 0) wait_n--;
        else if (avail) begin
          vif.rng_valid <= 1'b1;
          vif.rng_data  <= next_value();
        end
      end
    end
  endtask
endclass
