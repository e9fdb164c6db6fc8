// idl_retire_if: per-core retirement ingress, RETIRE_WIDTH slots per core clock cycle.
// Slot 0 is the oldest. There is no ready: the encoder never stalls the core.
// A trap slot (itype ITYPE_EXC or ITYPE_INT) carries epc in pc and the cause; it is not a
// retired instruction, and the next valid slot is the handler's first instruction.
interface idl_retire_if #(
  parameter int unsigned RETIRE_WIDTH = 2  // slots per cycle
);
  import idl_pkg::*;

  logic [RETIRE_WIDTH-1:0]              valid;  // slot holds a retirement or a trap
  logic [RETIRE_WIDTH-1:0][PC_W-1:0]    pc;     // retired pc, or epc of a trap slot
  itype_e [RETIRE_WIDTH-1:0]            itype;  // instruction type
  priv_e [RETIRE_WIDTH-1:0]             priv;   // privilege the slot executed at
  logic [RETIRE_WIDTH-1:0][CAUSE_W-1:0] cause;  // trap cause (trap slots only)

  modport core(output valid, output pc, output itype, output priv, output cause);
  modport enc(input valid, input pc, input itype, input priv, input cause);
  modport mon(input valid, input pc, input itype, input priv, input cause);
endinterface
