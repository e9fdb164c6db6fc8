// exp_trace: what one core's retirement stream says the trace must rebuild, taken from the
// events the retirement BFM drove: the retired pcs (itype below ITYPE_EXC) with their
// privilege levels, and the trap slots (epc, cause, interrupt flag) with the handler, which
// is the pc of the next retired instruction. Filled by dts_env from retire_bfm.events.
// With the instruction filters (doc/filter.rst) dts_env gives each slot's traced bit from the
// reference model (add_f): only traced retired pcs are expected, and a traced trap only with a
// traced handler (a handler that is not traced is a failing slot: TRAP with nh = 7, which a
// decoder does not list); n_untraced counts the retired pcs the filters cut.
class exp_trace;
  longint unsigned pcs[$];
  byte unsigned    privs[$];
  longint unsigned trap_epc[$];
  longint unsigned trap_handler[$];
  byte unsigned    trap_cause[$];
  bit              trap_int[$];
  int unsigned     n_events;       // slots driven, trap slots included
  int unsigned     n_disc;         // discontinuities
  protected bit    pending;        // the last trap still waits for its handler address
  protected bit    restart_due;    // no instruction retired since enable or a SYNC_END
  int unsigned     n_trap_unrec;   // traps before the restarting SYNC_START (not traced)
  int unsigned     n_untraced;     // retired instructions the filters do not trace
  int unsigned     n_trap_cut;     // traced traps whose handler is not traced

  function void clear();
    pcs.delete();
    privs.delete();
    trap_epc.delete();
    trap_handler.delete();
    trap_cause.delete();
    trap_int.delete();
    n_events = 0;
    n_disc   = 0;
    pending  = 0;
    restart_due  = 1;
    n_trap_unrec = 0;
    n_untraced   = 0;
    n_trap_cut   = 0;
  endfunction

  // A driven slot with its traced bit (the filters, from the reference model).
  function void add_f(longint unsigned pc, int unsigned itype, int unsigned priv,
                      int unsigned cause, bit traced);
    if (traced) begin
      add(pc, itype, priv, cause);
      return;
    end
    n_events++;
    // a pending trap whose handler is not traced ends at an off point (handler unknown)
    if (pending) begin
      void'(trap_epc.pop_back());
      void'(trap_handler.pop_back());
      void'(trap_cause.pop_back());
      void'(trap_int.pop_back());
      n_trap_cut++;
    end
    pending = 0;
    if (itype < 6) n_untraced++;
    restart_due = 1;
  endfunction

  // A flush with SYNC was requested while retirement was quiet: the encoder restarts with a
  // SYNC_START at the next retired instruction, and a trap before it cannot be traced (its
  // TRAP record would precede the SYNC that a decoder starts from).
  function void mark_restart();
    restart_due = 1;
  endfunction

  // Appends one driven slot; itype and priv as in doc/stream.rst.
  function void add(longint unsigned pc, int unsigned itype, int unsigned priv, int unsigned cause);
    n_events++;
    // The target of a trap is the pc (or epc) of the next slot.
    if (pending) trap_handler[trap_handler.size()-1] = pc;
    pending = 0;
    if (itype >= 6 && restart_due) begin
      n_trap_unrec++;
    end else if (itype >= 6) begin
      trap_epc.push_back(pc);
      trap_cause.push_back(cause);
      trap_int.push_back(itype == 7);
      trap_handler.push_back(0);
      pending = 1;
    end else begin
      restart_due = 0;
      pcs.push_back(pc);
      privs.push_back(priv);
      if (itype >= 2) n_disc++;
    end
  endfunction
endclass
