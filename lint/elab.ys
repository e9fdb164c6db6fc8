# Elaboration check of the whole design (make elab; @PARAMS@ is replaced with the -G options
# of the configuration). Fails on an unintended latch, a combinational loop, an undriven or a
# multiply driven net, or a crossing level made by logic (below).
read_slang --best-effort-hierarchy -f rtl/idl_dts.f --top idl_dts @PARAMS@
hierarchy -check -top idl_dts
proc
# The clock-gate wrapper holds the only intended latch.
select -assert-none t:$dlatch t:$adlatch %u t:$dlatchsr %u t:$sr %u idl_clk_gate*/* %d
# The first flop of every synchronizer (idl_sync_2ff, in every cell built on it), marked
# before its hierarchy is flattened.
setattr -set idl_sync_first 1 idl_sync_2ff*/w:meta_q
flatten
opt_clean
check -assert
# Every level that crosses leaves its source domain from a register: the D input of each
# synchronizer's first flop reaches back, through wires only, to a flop or a pin, so no
# decode can glitch into it. The DFT inputs are tied to their functional values and the
# synchronous resets folded into the flops first. Allowed: the AND by which idl_dap's
# synchronized TRST* forces its two TCK levels low while TCK may be stopped (its reset rises
# one TCK edge after both registers were cleared, so its inputs never change in opposite
# directions at one edge).
connect -set dft_test_mode_i 1'0
connect -set dft_scan_en_i 1'0
opt_expr
opt_clean
opt_dff -nodffe
select -set sync_first a:idl_sync_first %ci1:+[Q] a:idl_sync_first %d
# The cone stops at flop, latch and memory outputs (ports Q and RD_DATA) and at pins.
select -set sync_d @sync_first %ci1:+[D] @sync_first %d
select -set sync_cone @sync_d %ci*:-[Q,RD_DATA]
select -set trst_gate t:$logic_and n:*.?u_dbg_dom.?u_dap.$* %i
select -assert-none @sync_cone t:* %i t:$buf %d @trst_gate %d
