# make pnr, before clock-tree synthesis (PRE_CTS_TCL): a gated clock that leaves the unit
# through an output port (the power controller's root-gated clocks, *_gclk_o) got a port
# buffer at placement, and clock-tree synthesis skips a clock net that a buffer already drives:
# the flops behind the gate would get no tree. The port buffers of those outputs are removed,
# so the tree is built from the gate's output and the port stays on its root net.
set idl_clk_port_bufs {}
foreach bterm [[ord::get_db_block] getBTerms] {
  if {![string match *_gclk_o* [$bterm getName]] || [$bterm getIoType] ne "OUTPUT"} {
    continue
  }
  set net [$bterm getNet]
  if {$net eq "NULL"} {
    continue
  }
  foreach iterm [$net getITerms] {
    set inst [$iterm getInst]
    if {[$iterm isOutputSignal] && [string match BUF* [[$inst getMaster] getName]]} {
      lappend idl_clk_port_bufs [get_cells [$inst getName]]
    }
  }
}
puts "pnr: removing [llength $idl_clk_port_bufs] port buffers of gated clock outputs"
if {[llength $idl_clk_port_bufs] != 0} {
  remove_buffers $idl_clk_port_bufs
}
