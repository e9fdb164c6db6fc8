// retire_bfm: drives a commit log into one core's retirement ingress (idl_retire_if).
// A commit log has one line per slot event, "<pc: 16 hex> <itype 0-7> <priv 0-3> <cause: 2 hex>"
// (doc/stream.rst, "Retirement ingress"); load() reads one, gen_random() builds a legal
// synthetic one. run() waits for each rising edge of the core clock, taken from a clk_if
// through a virtual interface, and right after it updates the slots with nonblocking
// assignments, so the encoder samples stable values at the next edge. Slot 0 is the oldest
// event of a cycle; the used slots of a cycle are contiguous from slot 0. With probability
// bubble_pct a cycle carries no slot; otherwise slot 0 carries the next event and each further
// slot is used with probability fill_pct, until one is not. With probability lead_gap_pct
// (two or more slots) a non-bubble cycle leaves slot 0 invalid and starts at slot 1, so a
// valid slot follows an invalid one (doc/stream.rst, "Retirement ingress"). Invalid slots carry random junk
// unless junk_idle is 0. After the last event the slots stay idle and done is set. While
// hold is set (the core is halted, rc_core_model) no slot is driven and nothing is drawn;
// each of hold_pass cycles then carries pass_width events (default 1: one event in slot 0; a
// single step; 2 on a two-slot core: a step that retires two slots in its one cycle).
// retired_pcs holds the pc of every event with itype < ITYPE_EXC, in order, for the checker.
class retire_bfm #(
  int RW = 2  // retirement slots per cycle
);
  typedef struct packed {
    logic [idl_pkg::PC_W-1:0]    pc;
    idl_pkg::itype_e             itype;
    idl_pkg::priv_e              priv;
    logic [idl_pkg::CAUSE_W-1:0] cause;
  } slot_t;

  virtual idl_retire_if #(.RETIRE_WIDTH(RW)) vif;
  virtual clk_if                             cvif;

  // Knobs
  int unsigned bubble_pct = 0;    // probability (0..100) that a cycle carries no slot
  int unsigned fill_pct = 100;    // probability that slot k > 0 is used in a non-bubble cycle
  int unsigned lead_gap_pct = 0;  // probability that a non-bubble cycle starts at slot 1
  bit          junk_idle = 1;     // drive random pc/itype/priv/cause on invalid slots
  // Run control (rc_core_model): while hold is set the core is halted and run() drives no
  // slot; hold_pass > 0 lets that many cycles each carry one event in slot 0 (single step).
  bit          hold = 0;
  int unsigned hold_pass = 0;
  int unsigned pass_width = 1;  // events in each hold_pass cycle, slots 0 up (1 to RW)

  // The event stream and what the checker needs from it
  slot_t       events[$];
  logic [idl_pkg::PC_W-1:0] retired_pcs[$];
  int unsigned n_lines;    // events in the stream
  int unsigned n_retired;  // events with itype < ITYPE_EXC
  int unsigned n_disc;     // discontinuities (BR_T, JUMP, JUMP_IND, XRET)
  int unsigned n_exc;      // ITYPE_EXC trap slots
  int unsigned n_int;      // ITYPE_INT trap slots
  int unsigned n_priv_chg; // events whose priv differs from the previous instruction's

  // Progress of run()
  int unsigned n_cycles;   // cycles driven, bubbles included
  int unsigned n_bubbles;  // cycles with no valid slot while events remained
  int unsigned n_lead_gaps;  // cycles whose slot 0 was left invalid ahead of a valid slot
  int unsigned n_driven;   // events driven so far
  int unsigned n_held;     // cycles with no slot because the core was halted (hold)
  bit          done;       // all events driven, slots idle

  protected bit [31:0]      rng_state;
  protected idl_pkg::priv_e last_priv;  // priv of the previous instruction, for n_priv_chg

  function new(virtual idl_retire_if #(.RETIRE_WIDTH(RW)) vif_i, virtual clk_if cvif_i,
               int unsigned seed = 1);
    vif  = vif_i;
    cvif = cvif_i;
    rng_state = (seed == 0) ? 32'h9e37_79b9 : seed;
    clear();
  endfunction

  // xorshift32: deterministic and fast, independent of the simulator's seed.
  protected function int unsigned rand32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  protected function int unsigned rand_range(int unsigned lo, int unsigned hi);
    return lo + (rand32() % (hi - lo + 1));
  endfunction

  protected function bit chance(int unsigned pct);
    return (pct != 0) && (rand_range(1, 100) <= pct);
  endfunction

  function void clear();
    events.delete();
    retired_pcs.delete();
    n_lines    = 0;
    n_retired  = 0;
    n_disc     = 0;
    n_exc      = 0;
    n_int      = 0;
    n_priv_chg = 0;
    n_cycles   = 0;
    n_bubbles  = 0;
    n_lead_gaps = 0;
    n_driven   = 0;
    n_held     = 0;
    done       = 0;
  endfunction

  protected function void fail(string reason);
    $display("TEST FAILED: retire_bfm: %s", reason);
    $fatal(1);
  endfunction

  // Appends one event and updates the checker fields.
  function void push(logic [63:0] pc, idl_pkg::itype_e itype, idl_pkg::priv_e priv,
                     logic [7:0] cause);
    slot_t s;
    s.pc    = pc;
    s.itype = itype;
    s.priv  = priv;
    s.cause = cause;
    if (itype < idl_pkg::ITYPE_EXC) begin
      if (n_retired != 0 && priv != last_priv) n_priv_chg++;
      last_priv = priv;
      retired_pcs.push_back(pc);
      n_retired++;
    end
    if (itype inside {idl_pkg::ITYPE_BR_T, idl_pkg::ITYPE_JUMP, idl_pkg::ITYPE_JUMP_IND,
                      idl_pkg::ITYPE_XRET})
      n_disc++;
    if (itype == idl_pkg::ITYPE_EXC) n_exc++;
    if (itype == idl_pkg::ITYPE_INT) n_int++;
    events.push_back(s);
    n_lines++;
  endfunction

  // Number of positions where the stream breaks doc/stream.rst: the event after a
  // sequential instruction or a not-taken branch must be at pc + 4.
  function int unsigned count_illegal(bit report = 1);
    int unsigned bad = 0;
    for (int i = 0; i + 1 < events.size(); i++) begin
      if (events[i].itype inside {idl_pkg::ITYPE_SEQ, idl_pkg::ITYPE_BR_NT} &&
          events[i + 1].pc != events[i].pc + 64'd4) begin
        if (report && bad < 5) begin
          $display("retire_bfm: event %0d at %016h (itype %0d) followed by %016h", i, events[i].pc,
                   events[i].itype, events[i+1].pc);
        end
        bad++;
      end
    end
    return bad;
  endfunction

  protected function int hex_digit(byte c);
    if (c >= "0" && c <= "9") return int'(c) - int'("0");
    if (c >= "a" && c <= "f") return int'(c) - int'("a") + 10;
    if (c >= "A" && c <= "F") return int'(c) - int'("A") + 10;
    return -1;
  endfunction

  // The line without its end-of-line characters.
  protected function string chomp(string line);
    int len = line.len();
    while (len > 0 && (line[len-1] == "\n" || line[len-1] == 8'd13)) len--;
    return (len == 0) ? "" : line.substr(0, len - 1);
  endfunction

  // Parses one line; returns 0 when it does not have the exact commit-log format.
  protected function bit parse_line(string raw, output slot_t s);
    string line = chomp(raw);
    int d;
    logic [63:0] pc = '0;
    logic [7:0] cause = '0;
    if (line.len() != 23 || line[16] != " " || line[18] != " " || line[20] != " ") return 0;
    for (int i = 0; i < 16; i++) begin
      d = hex_digit(line[i]);
      if (d < 0) return 0;
      pc = {pc[59:0], 4'(d)};
    end
    if (line[17] < "0" || line[17] > "7") return 0;
    if (line[19] < "0" || line[19] > "3") return 0;
    for (int i = 21; i < 23; i++) begin
      d = hex_digit(line[i]);
      if (d < 0) return 0;
      cause = {cause[3:0], 4'(d)};
    end
    s.pc    = pc;
    s.itype = idl_pkg::itype_e'(line[17] - "0");
    s.priv  = idl_pkg::priv_e'(line[19] - "0");
    s.cause = cause;
    return 1;
  endfunction

  // Reads a commit log; returns its number of lines. A missing or empty file, a line that
  // does not parse, or a stream that breaks the sequential rule ends the test.
  function int load(string path);
    int fd;
    int lineno = 0;
    string line;
    slot_t s;
    clear();
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open commit log %s", path));
      return 0;
    end
    forever begin
      int got;
      got = $fgets(line, fd);
      if (got == 0) break;
      lineno++;
      if (!parse_line(line, s)) begin
        $fclose(fd);
        fail($sformatf("%s line %0d does not parse: '%s'", path, lineno, chomp(line)));
        return 0;
      end
      push(s.pc, s.itype, s.priv, s.cause);
    end
    $fclose(fd);
    if (n_lines == 0) begin
      fail($sformatf("commit log %s is empty", path));
      return 0;
    end
    if (count_illegal() != 0) begin
      fail($sformatf("commit log %s breaks the pc + 4 rule after a sequential slot", path));
      return 0;
    end
    return n_lines;
  endfunction

  // Builds a legal synthetic stream of n events in memory (replacing any loaded one).
  // Code lives in a few regions (one far from the others, so upper address slices change);
  // loops of a fixed body give repeated branch/target pairs; calls and returns give direct
  // and indirect jumps; trap_pct of the steps raise an exception or an interrupt into the
  // handler at handler_pc, which runs in machine mode and returns with XRET (to epc for an
  // interrupt, epc + 4 for an exception) at the interrupted privilege. start_priv is the
  // privilege of the first instruction; trap returns may also drop from M to U mode.
  function void gen_random(int n, int unsigned seed = 1, int unsigned trap_pct = 3,
                           int unsigned far_pct = 5, idl_pkg::priv_e start_priv = idl_pkg::PRIV_M,
                           logic [63:0] handler_pc = 64'h0000_0000_8000_0100);
    logic [63:0] region[4];
    logic [63:0] targets[16];
    logic [63:0] pc;
    logic [63:0] epc;
    logic [63:0] ret_stack[$];
    idl_pkg::priv_e priv;
    idl_pkg::priv_e trap_priv;
    bit          in_handler;
    int unsigned hstep;
    int unsigned hlen;
    clear();
    if (seed != 0) rng_state = seed;
    region[0] = 64'h0000_0000_8000_1000;
    region[1] = 64'h0000_0000_8004_0000;
    region[2] = 64'h0000_0000_8123_4000;
    region[3] = 64'hffff_ffc0_0020_0000;
    foreach (targets[i]) targets[i] = region[rand_range(0, 2)] + 64'(rand_range(0, 4095) * 4);
    pc         = region[0];
    priv       = start_priv;
    trap_priv  = start_priv;
    epc        = '0;
    in_handler = 0;
    hstep      = 0;
    hlen       = 0;
    while (n_lines < n) begin
      if (in_handler) begin
        // Trap handler: straight code with a not-taken branch, then XRET.
        if (hstep + 1 < hlen) begin
          push(pc, (hstep == 2) ? idl_pkg::ITYPE_BR_NT : idl_pkg::ITYPE_SEQ, priv, 8'h00);
          pc += 4;
          hstep++;
        end else begin
          push(pc, idl_pkg::ITYPE_XRET, priv, 8'h00);
          pc         = epc;
          priv       = trap_priv;
          in_handler = 0;
        end
      end else if (chance(trap_pct)) begin
        // Trap at the next instruction: epc = pc (an exception's faulting instruction or an
        // interrupt's next instruction; neither retires).
        bit          is_int = chance(40);
        int unsigned pick = rand_range(0, 3);
        logic [7:0]  cause;
        if (is_int) begin
          cause = 8'(3 + 4 * (pick % 3));  // software, timer or external interrupt
        end else begin
          case (pick)
            0: cause = 8'd2;  // illegal instruction
            1: cause = 8'd3;  // breakpoint
            2: cause = 8'(8 + int'(priv));  // environment call from U, S or M
            default: cause = 8'd5;  // load access fault
          endcase
        end
        push(pc, is_int ? idl_pkg::ITYPE_INT : idl_pkg::ITYPE_EXC, priv, cause);
        epc        = is_int ? pc : pc + 4;
        // Some returns from machine mode go to user mode, as an mret with MPP = U does.
        trap_priv  = (priv == idl_pkg::PRIV_M && chance(30)) ? idl_pkg::PRIV_U : priv;
        pc         = handler_pc;
        priv       = idl_pkg::PRIV_M;
        in_handler = 1;
        hstep      = 0;
        hlen       = rand_range(2, 12);
      end else begin
        int unsigned kind = rand_range(0, 99);
        if (kind < 40) begin
          // Loop: body of len instructions ending in a backward taken branch, iters times.
          int unsigned len = rand_range(1, 8);
          int unsigned iters = rand_range(2, 40);
          logic [63:0] base = pc;
          for (int it = 0; it < iters && n_lines < n; it++) begin
            for (int k = 0; k + 1 < len && n_lines < n; k++) begin
              push(base + 64'(k) * 64'd4, idl_pkg::ITYPE_SEQ, priv, 8'h00);
            end
            if (n_lines < n)
              push(base + 64'(len - 1) * 64'd4,
                   (it + 1 == iters) ? idl_pkg::ITYPE_BR_NT : idl_pkg::ITYPE_BR_T, priv, 8'h00);
          end
          pc = base + 64'(len) * 64'd4;
        end else if (kind < 60) begin
          // Straight code with not-taken branches.
          int unsigned len = rand_range(1, 12);
          for (int k = 0; k < len && n_lines < n; k++) begin
            push(pc, chance(25) ? idl_pkg::ITYPE_BR_NT : idl_pkg::ITYPE_SEQ, priv, 8'h00);
            pc += 4;
          end
        end else if (kind < 72) begin
          // Forward or backward taken branch to a frequent target.
          push(pc, idl_pkg::ITYPE_BR_T, priv, 8'h00);
          pc = targets[rand_range(0, 15)];
        end else if (kind < 84) begin
          // Call: direct jump, remember the return address.
          push(pc, idl_pkg::ITYPE_JUMP, priv, 8'h00);
          if (ret_stack.size() < 16) ret_stack.push_back(pc + 4);
          pc = chance(far_pct) ? region[3] + 64'(rand_range(0, 1023) * 4) :
            targets[rand_range(0, 15)];
        end else if (kind < 94 && ret_stack.size() != 0) begin
          // Return: indirect jump to the last return address.
          push(pc, idl_pkg::ITYPE_JUMP_IND, priv, 8'h00);
          pc = ret_stack.pop_back();
        end else begin
          // Indirect jump through a table, anywhere.
          push(pc, idl_pkg::ITYPE_JUMP_IND, priv, 8'h00);
          pc = region[rand_range(0, 3)] + 64'(rand_range(0, 65535) * 4);
        end
      end
    end
    if (count_illegal() != 0) fail("gen_random built an illegal stream");
  endfunction

  protected function slot_t junk();
    slot_t s;
    s.pc    = {rand32(), rand32()};
    s.itype = idl_pkg::itype_e'(rand32() & 7);
    s.priv  = idl_pkg::priv_e'(rand32() & 3);
    s.cause = 8'(rand32());
    return s;
  endfunction

  protected function void drive_cycle(bit [RW-1:0] valid, slot_t slots[RW]);
    for (int k = 0; k < RW; k++) begin
      vif.valid[k] <= valid[k];
      vif.pc[k]    <= slots[k].pc;
      vif.itype[k] <= slots[k].itype;
      vif.priv[k]  <= slots[k].priv;
      vif.cause[k] <= slots[k].cause;
    end
  endfunction

  // Drives all slots invalid now.
  function void idle();
    slot_t slots[RW];
    for (int k = 0; k < RW; k++) slots[k] = junk_idle ? junk() : slot_t'(0);
    drive_cycle('0, slots);
  endfunction

  // Drives the stream, one cycle per rising clock edge, then leaves the slots idle.
  task run();
    int unsigned next = 0;
    idle();
    while (next < events.size()) begin
      bit [RW-1:0] valid = '0;
      slot_t slots[RW];
      @(posedge cvif.clk);
      n_cycles++;
      for (int k = 0; k < RW; k++) slots[k] = junk_idle ? junk() : slot_t'(0);
      if (hold && hold_pass == 0) begin
        n_held++;
      end else if (hold) begin
        for (
          int k = 0; k < RW && (k == 0 || k < int'(pass_width)) && next < events.size(); k++
        ) begin
          valid[k] = 1'b1;
          slots[k] = events[next];
          next++;
        end
        hold_pass--;
      end else if (chance(bubble_pct)) begin
        n_bubbles++;
      end else begin
        int first;
        first = (RW > 1 && chance(lead_gap_pct)) ? 1 : 0;
        if (first != 0) n_lead_gaps++;
        for (int k = first; k < RW && next < events.size(); k++) begin
          if (k != first && !chance(fill_pct)) break;
          valid[k] = 1'b1;
          slots[k] = events[next];
          next++;
        end
      end
      drive_cycle(valid, slots);
      n_driven = next;
    end
    @(posedge cvif.clk);
    idle();
    done = 1;
  endtask
endclass
