// idl_bte_fcmp: address and AxPROT compare of one address channel (AW or AR) of the bus trace
//   encoder's filter (doc/filter.rst, Bus encoder: conditions).
// Function: pass_o = range condition over the ranges enabled for this channel (in at least
//   one enabled include range if any is enabled, in no enabled exclude range) AND
//   ((AxPROT ^ VALUE) & CARE) == 0. Bounds are inclusive; a range with LO > HI holds no
//   address.
// Latency: combinational (four 40-bit magnitude compares and the prot compare in parallel);
//   idl_bte_front registers the result from the D1 stage into D2.
// Handshakes: none.
module idl_bte_fcmp
  import idl_pkg::*;
  import idl_bte_pkg::*;
(
  // address payload of the stage
  input  logic [AXI_ADDR_W-1:0]               addr_i,  // AxADDR
  input  logic [2:0]                          prot_i,  // AxPROT
  // configuration (quasi-static)
  input  logic [FILT_RANGES-1:0]              en_i,    // range enabled for this channel
  input  logic [FILT_RANGES-1:0]              excl_i,  // exclude range
  input  logic [FILT_RANGES-1:0][AXI_ADDR_W-1:0] lo_i, // lower bounds
  input  logic [FILT_RANGES-1:0][AXI_ADDR_W-1:0] hi_i, // upper bounds, inclusive
  input  logic [2:0]                          pval_i,  // BTE_PROT_FILT.VALUE
  input  logic [2:0]                          pcare_i, // BTE_PROT_FILT.CARE
  // result
  output logic                                pass_o   // the transaction passes
);

  logic [FILT_RANGES-1:0] in_rng;   // address inside range r
  logic                   inc_any;  // an include range is enabled
  logic                   inc_hit;  // inside an enabled include range
  logic                   exc_hit;  // inside an enabled exclude range
  logic                   prot_ok;

  always_comb begin
    for (int unsigned r = 0; r < FILT_RANGES; r++) begin
      in_rng[r] = (addr_i >= lo_i[r]) && (addr_i <= hi_i[r]);
    end
  end

  assign inc_any = |(en_i & ~excl_i);
  assign inc_hit = |(en_i & ~excl_i & in_rng);
  assign exc_hit = |(en_i & excl_i & in_rng);
  assign prot_ok = ((prot_i ^ pval_i) & pcare_i) == 3'b000;
  assign pass_o  = (!inc_any || inc_hit) && !exc_hit && prot_ok;

endmodule
