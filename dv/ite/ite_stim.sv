// ite_stim: retirement stream generator for the instruction encoder tests. It walks a
// program made of basic blocks (created on first visit, or defined by a directed test) and
// returns RETIRE_WIDTH slots per cycle, consistent with doc/stream.rst: sequential
// instructions step by 4, a discontinuity's target is the next valid slot, a trap slot
// carries the epc (the next pc) and is followed by the handler, which ends with an xret to
// the epc (interrupt) or epc + 4 (exception) at the privilege before the trap.
// Knobs are public fields, in percent unless stated. Slots that are not valid carry random
// contents. Only $urandom is used (fixed seeds, fast).
class ite_stim;

  typedef struct {
    int            len;        // instructions, the last one is the terminator
    bit [2:0]      term;       // ITYPE_BR_T (conditional), ITYPE_JUMP or ITYPE_JUMP_IND
    bit [PC_W-1:0] tgt;        // taken target
    bit [PC_W-1:0] tgt2;       // second target of an indirect jump
    int            taken_pct;  // conditional branch taken probability
    int            iters;      // >= 0: taken this many times, then falls through once
    int            count;      // iterations done
  } blk_t;

  int unsigned     rw;
  // knobs
  int              p_bubble;      // a slot is empty
  int              p_hole;        // RETIRE_WIDTH 2: slot 0 empty, slot 1 valid
  int              p_trap;        // a trap slot at an instruction boundary (per mille)
  int              p_new_tgt;     // a new block's target is a fresh address
  int              p_far;         // a fresh address differs above bit 31
  int              min_len;       // shortest new basic block
  int              max_len;       // longest new basic block
  int              max_handler;   // longest trap handler
  bit              force_trap;    // directed: a trap right after the next discontinuity
  bit              trap_next;     // directed: the next slot is a trap slot
  bit              stop_at_xret;  // directed: after the next xret, hold (empty slots)
  bit              stop_at_trap;  // directed: after the next trap slot, hold (the trap waits
                                  // for its handler)
  bit              hold;          // no valid slot until cleared
  bit [PC_W-1:0]   stop_pc;       // directed: hold when the next pc is stop_pc for the
  int              stop_visits;   // stop_visits-th time (0: off)
  // program state
  blk_t            blk[bit [PC_W-1:0]];
  bit [PC_W-1:0]   starts[$];
  bit [PC_W-1:0]   pc;            // next pc
  bit [PRIV_W-1:0] priv;
  bit [PC_W-1:0]   cur_blk;
  int              cur_idx;
  int              h_left;        // instructions left in the current handler (0: none)
  bit [PC_W-1:0]   ret_pc[$];
  bit [PRIV_W-1:0] ret_priv[$];
  int              h_save_idx[$];
  bit [PC_W-1:0]   h_save_blk[$];
  int              h_left_save[$];
  bit              after_disc;
  bit              last_trap;     // the last slot given was a trap slot

  function new(int unsigned n, bit [PC_W-1:0] entry);
    rw = n;
    p_bubble = 20;
    p_hole = 3;
    p_trap = 10;
    p_new_tgt = 30;
    p_far = 20;
    min_len = 1;
    max_len = 8;
    max_handler = 6;
    force_trap = 0;
    trap_next = 0;
    stop_at_xret = 0;
    stop_at_trap = 0;
    hold = 0;
    stop_visits = 0;
    priv = PRIV_U;
    h_left = 0;
    after_disc = 0;
    jump_to(entry);
  endfunction

  function bit [PC_W-1:0] rand64();
    return {$urandom(), $urandom()};
  endfunction

  // A fresh, 4-byte aligned address near, mid-range or far from a.
  function bit [PC_W-1:0] fresh(bit [PC_W-1:0] a);
    bit [PC_W-1:0] r;
    int sel;
    r = a;
    sel = $urandom_range(99);
    if (sel < p_far / 2) r = rand64();
    else if (sel < p_far) r[47:0] = 48'(rand64());
    else if (sel < 60) r[31:0] = $urandom();
    else r[15:0] = 16'($urandom());
    r[1:0] = 2'b00;
    return r;
  endfunction

  function void def_block(bit [PC_W-1:0] a, int len, bit [2:0] term, bit [PC_W-1:0] tgt,
                          int taken_pct, int iters);
    blk_t b;
    b.len = len;
    b.term = term;
    b.tgt = tgt;
    b.tgt2 = tgt;
    b.taken_pct = taken_pct;
    b.iters = iters;
    b.count = 0;
    if (!blk.exists(a)) starts.push_back(a);
    blk[a] = b;
  endfunction

  local function void make_block(bit [PC_W-1:0] a);
    blk_t b;
    int sel;
    b.len = $urandom_range(max_len, (min_len < max_len) ? min_len : max_len);
    sel = $urandom_range(99);
    b.term = (sel < 50) ? ITYPE_BR_T : (sel < 75) ? ITYPE_JUMP : ITYPE_JUMP_IND;
    b.tgt = (starts.size() == 0 || $urandom_range(99) < p_new_tgt) ? fresh(a) :
            starts[$urandom_range(starts.size() - 1)];
    b.tgt2 = (starts.size() == 0 || $urandom_range(99) < 50) ? fresh(a) :
             starts[$urandom_range(starts.size() - 1)];
    b.taken_pct = $urandom_range(100);
    b.iters = -1;
    b.count = 0;
    blk[a] = b;
    starts.push_back(a);
  endfunction

  function void jump_to(bit [PC_W-1:0] a);
    pc = a;
    if (h_left > 0) return;
    if (!blk.exists(a)) make_block(a);
    cur_blk = a;
    cur_idx = 0;
  endfunction

  // One slot; holds once the next pc reaches stop_pc for the stop_visits-th time.
  function mdl_slot_t next_slot();
    mdl_slot_t s;
    s = gen_slot();
    if (stop_visits > 0 && pc == stop_pc) begin
      stop_visits--;
      if (stop_visits == 0) hold = 1;
    end
    return s;
  endfunction

  // One slot: an instruction or a trap slot.
  local function mdl_slot_t gen_slot();
    mdl_slot_t s;
    s.valid = 1;
    s.cause = 0;
    if ((force_trap && after_disc) || trap_next || (ret_pc.size() < 2 && $urandom_range(
        999
      ) < p_trap)) begin
      bit intr;
      intr = 1'($urandom_range(1));
      force_trap = force_trap && !after_disc;
      trap_next = 0;
      s.pc = pc;
      s.itype = intr ? ITYPE_INT : ITYPE_EXC;
      s.priv = priv;
      s.cause = 8'($urandom_range(intr ? 15 : 23));
      ret_pc.push_back(intr ? pc : pc + 4);
      ret_priv.push_back(priv);
      h_save_idx.push_back(cur_idx + (intr ? 0 : 1));
      h_save_blk.push_back(cur_blk);
      h_left_save.push_back(h_left);
      priv = ($urandom_range(3) == 0) ? PRIV_S : PRIV_M;
      h_left = $urandom_range(max_handler, 1);
      pc = 64'h0000_0000_8000_0100 + (intr ? 64'h40 : 64'h0) + 64'(4 * s.cause) * 64'h10;
      after_disc = 0;
      last_trap = 1;
      if (stop_at_trap) begin
        hold = 1;
        stop_at_trap = 0;
      end
      return s;
    end
    last_trap = 0;
    s.pc = pc;
    s.priv = priv;
    after_disc = 0;
    if (h_left > 0) begin
      // trap handler: sequential code, then xret
      h_left--;
      if (h_left == 0) begin
        s.itype = ITYPE_XRET;
        pc = ret_pc.pop_back();
        priv = ret_priv.pop_back();
        h_left = h_left_save.pop_back();
        cur_blk = h_save_blk.pop_back();
        cur_idx = h_save_idx.pop_back();
        after_disc = 1;
        if (stop_at_xret) begin
          hold = 1;
          stop_at_xret = 0;
        end
        // an exception skips the faulting instruction; past the terminator, start afresh
        if (h_left == 0 && cur_idx >= blk[cur_blk].len) jump_to(pc);
      end else begin
        s.itype = ITYPE_SEQ;
        pc += 4;
      end
      return s;
    end
    if (cur_idx < blk[cur_blk].len - 1) begin
      s.itype = ($urandom_range(9) == 0) ? ITYPE_BR_NT : ITYPE_SEQ;
      pc += 4;
      cur_idx++;
      return s;
    end
    begin
      bit taken;
      blk_t b;
      b = blk[cur_blk];
      case (b.term)
        ITYPE_BR_T: begin
          if (b.iters >= 0) begin
            taken = (b.count < b.iters);
            b.count = taken ? b.count + 1 : 0;
            blk[cur_blk] = b;
          end else taken = ($urandom_range(99) < b.taken_pct);
          s.itype = taken ? ITYPE_BR_T : ITYPE_BR_NT;
          after_disc = taken;
          jump_to(taken ? b.tgt : pc + 4);
        end
        ITYPE_JUMP: begin
          s.itype = ITYPE_JUMP;
          after_disc = 1;
          jump_to(b.tgt);
        end
        default: begin
          s.itype = ITYPE_JUMP_IND;
          after_disc = 1;
          jump_to(($urandom_range(1) != 0) ? b.tgt : b.tgt2);
        end
      endcase
    end
    return s;
  endfunction

  function mdl_slot_t empty_slot();
    mdl_slot_t s;
    s.valid = 0;
    s.pc = rand64();
    s.itype = 3'($urandom());
    s.priv = 2'($urandom());
    s.cause = 8'($urandom());
    return s;
  endfunction

  // The slots of one cycle; quiet gives empty slots only.
  function void next_cycle(bit quiet, ref mdl_slot_t slots[$]);
    slots.delete();
    for (int i = 0; i < int'(rw); i++) slots.push_back(empty_slot());
    if (quiet || hold) begin
      // Random streams do not stop right after a trap slot, so that a flush with SYNC finds
      // no trap waiting for its handler; that case (a TRAP with nh = 7) is left to the
      // directed test, which stops there with stop_at_trap.
      if (last_trap && !hold) begin
        int p;
        p = p_trap;
        p_trap = 0;
        slots[0] = next_slot();
        p_trap = p;
      end
      return;
    end
    if (rw == 2 && $urandom_range(99) < p_hole) begin
      slots[1] = next_slot();
      return;
    end
    for (int i = 0; i < int'(rw); i++) begin
      if ($urandom_range(99) < p_bubble) break;
      slots[i] = next_slot();
      if (hold) break;
    end
  endfunction
endclass
