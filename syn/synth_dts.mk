# make synth: the whole subsystem idl_dts synthesized with the OpenROAD flow on ASAP7 and
# timed before placement at the slow corner at its four clocks (doc/synthesis.rst, whole
# design). Called by the top Makefile.
#   CONFIG=main|smallest  shipped configuration (default main)
#   SYN_BUILD=build/syn_dts  build folder, the flow's work folder
# Steps: the flow's synth, then syn/dts_sta.tcl on its result: the worst path per clock
# group, the cell count (report unit_summary_dts.txt); target sta repeats only the timing.
ifeq ($(strip $(FLOW_HOME)),)
  $(error FLOW_HOME is not set: it must name the OpenROAD flow's flow folder)
endif

CONFIG    ?= main
SYN_BUILD ?= build/syn_dts
SYN_WORK  := $(abspath $(SYN_BUILD))
SYN_SRC   := $(SYN_WORK)/src
export TMPDIR := /tmp

cfg_params = $(shell sed -e ':a' -e '/\\$$/N; s/\\\n//; ta' cfg/$(CONFIG).mk | \
  sed -n 's/^CFG_PARAMS *:= *//p')
dts_params = $(subst =, ,$(cfg_params))

orfs = env -u MAKEFLAGS -u MFLAGS -u MAKEOVERRIDES $(MAKE) --no-print-directory \
  -C $(SYN_WORK) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/idl_dts.mk) \
  WORK_HOME=$(SYN_WORK) FLOW_VARIANT=$(CONFIG) SYN_SRC=$(SYN_SRC) \
  UNIT_PARAMS='$(dts_params)'
reports = $(SYN_WORK)/reports/asap7/idl_dts/$(CONFIG)

.PHONY: all sta
all:
	@mkdir -p $(SYN_WORK)
	rm -rf $(SYN_SRC)
	cp -a rtl $(SYN_SRC)
	git rev-parse HEAD > $(SYN_SRC).HEAD
	git status --porcelain -- rtl > $(SYN_SRC).status
	$(orfs) synth
	$(MAKE) -f syn/synth_dts.mk sta CONFIG=$(CONFIG) SYN_BUILD=$(SYN_BUILD)

# Timing of an existing synthesis result only.
sta:
	$(orfs) run RUN_SCRIPT=$(abspath syn/dts_sta.tcl) RUN_LOG_NAME_STEM=dts_sta
	cat $(reports)/unit_summary_dts.txt
