# idl_funnel_arb with its two idl_funnel_drr levels, unbounded proofs (abc pdr), W 32:
#   prove   safety, free configuration (enables, weights, flush in every cycle); two
#           instruction inputs, one bus input and the system input (NUM_CORES 2, NUM_TAPS 1:
#           a round-robin choice at both levels); packets of up to 3 words.
#   credit  the credit bound of every member at both levels with a constant configuration,
#           no flush and weights of 0 to 2; the same inputs and packets.
#   starve  the wait bound of input 0 with a constant configuration, no flush, weights of
#           0 or 1 and packets of up to 2 words; the same inputs; WAIT_MAX 108 (from the
#           funnel page's no-starvation argument, doc/formal.rst).
#   cover, cover_starve: the properties are reached in both environments.
[tasks]
prove free
credit constant
starve wait
cover free
cover_starve wait

[options]
prove: mode prove
credit: mode prove
starve: mode prove
cover: mode cover
cover: depth 14
cover_starve: mode cover
cover_starve: depth 14

[engines]
prove: abc pdr
credit: abc pdr
starve: abc pdr
cover: smtbmc yices
cover_starve: smtbmc yices

[script]
free: read_slang -f files.f --top idl_funnel_arb_fv -G STARVE=0
constant: read_slang -f files.f --top idl_funnel_arb_fv -G STARVE=1
wait: read_slang -f files.f -f wait.f --top idl_funnel_arb_fv
prep -top idl_funnel_arb_fv

[files]
../../../rtl/funnel/idl_funnel_drr.sv
../../../rtl/funnel/idl_funnel_arb.sv
idl_funnel_arb_fv.sv

[file files.f]
idl_funnel_drr.sv
idl_funnel_arb.sv
idl_funnel_arb_fv.sv

[file wait.f]
-G STARVE=1
-G PKT_MAX=2
-G W_MAX=1
-G WAIT_MAX=108
