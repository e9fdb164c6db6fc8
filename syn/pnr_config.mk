# OpenROAD flow configuration of make pnr: placement, clock-tree synthesis and routing of one
# unit of a shipped configuration on ASAP7 (doc/synthesis.rst, placed and routed units).
# PNR_UNIT names the unit; its top, sources and ABC period come from its synthesis
# configuration syn/idl_<unit>.mk (shared with make synth-unit and make synth; the per-domain
# blocks of idl_dts all from syn/idl_dom.mk), which reads
# the settings of syn/orfs_asap7.mk and the one SDC syn/idl_dts.sdc. UNIT_PARAMS and SYN_SRC
# come from syn/pnr.mk. Everything below is the same for every unit.
ifeq ($(strip $(PNR_UNIT)),)
  $(error PNR_UNIT is not set: run the flow through make pnr)
endif
# A per-domain block of idl_dts (<x>_dom) has no file of its own: syn/idl_dom.mk serves all.
include $(firstword $(wildcard $(dir $(DESIGN_CONFIG))idl_$(PNR_UNIT).mk) \
  $(dir $(DESIGN_CONFIG))idl_dom.mk)

# The synchronous resets of the units are timed (buffered by placement), see idl_dts.sdc.
export IDL_TIME_SYNC_RESETS = 1
# Floorplan: 40 % of the core area in cells (orfs_asap7.mk) leaves the router room on the
# few layers of ASAP7; the placer spreads to the platform's target density.
# Timing repair after placement and after the clock tree, on every violating endpoint.
export TNS_END_PERCENT    = 100
# Hold is repaired to a small positive margin, so that the fast corner read after routing
# (extracted parasitics) does not turn a just-met path into a violation.
export HOLD_SLACK_MARGIN  = 10
# A gated clock that leaves the unit (the power controller's root gates) keeps no port buffer,
# so that clock-tree synthesis builds the tree behind the gate (syn/pnr_clock_ports.tcl).
export PRE_CTS_TCL        = $(abspath $(dir $(DESIGN_CONFIG))pnr_clock_ports.tcl)
# Density fill and the GDS merge are not needed for the figures of record.
export USE_FILL           = 0
