# Elaboration check of the whole design (make elab; @PARAMS@ is replaced with the -G options
# of the configuration). Fails on an unintended latch, a combinational loop, an undriven or a
# multiply driven net.
read_slang --best-effort-hierarchy -f rtl/idl_dts.f --top idl_dts @PARAMS@
hierarchy -check -top idl_dts
proc
# The clock-gate wrapper holds the only intended latch.
select -assert-none t:$dlatch t:$adlatch %u t:$dlatchsr %u t:$sr %u idl_clk_gate*/* %d
flatten
opt_clean
check -assert
