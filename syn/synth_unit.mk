# make synth-unit: synthesis and pre-placement timing of single units with the OpenROAD flow
# on ASAP7 (doc/synthesis.rst, per-unit timing). Called by the top Makefile.
#   UNIT=ite|funnel|pktz|fifo_async|sink_sram|fifo_funnel|sink_mem|trig|trig_cmp|axi_tracker|
#        pmu|bte|ctm|runctl|pwr|auth|jtag|tport|ts_sync|sync_gray|ts_gen  units to run (default:
#        all but the last three)
#   CONFIG=main|smallest  shipped configuration whose parameters are used (default main)
#   SNAPSHOT=0            reuse the RTL copy in <SYN_BUILD>/src instead of copying rtl/ again
#   SYN_BUILD=build/syn   build folder, the flow's work folder (default build/syn)
# Steps per unit: the flow's synth, synth-report (post-synthesis timing), floorplan (with its
# setup repair by sizing), then syn/unit_sta.tcl on both results for per-corner figures.
ifeq ($(strip $(FLOW_HOME)),)
  $(error FLOW_HOME is not set: it must name the OpenROAD flow's flow folder)
endif

UNIT      ?= ite funnel pktz fifo_async sink_sram fifo_funnel sink_mem trig trig_cmp \
             axi_tracker pmu bte ctm runctl pwr auth
CONFIG    ?= main
SNAPSHOT  ?= 1
SYN_BUILD ?= build/syn
SYN_WORK  := $(abspath $(SYN_BUILD))
SYN_SRC   := $(SYN_WORK)/src
export TMPDIR := /tmp

include syn/unit_params.mk

# The flow runs in the build folder with its work folder there; MAKEFLAGS of this build stay out.
orfs = env -u MAKEFLAGS -u MFLAGS -u MAKEOVERRIDES $(MAKE) --no-print-directory \
  -C $(SYN_WORK) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/idl_$(1).mk) \
  WORK_HOME=$(SYN_WORK) FLOW_VARIANT=$(CONFIG) SYN_SRC=$(SYN_SRC) \
  UNIT_PARAMS='$(params_$(1))'
reports = $(SYN_WORK)/reports/asap7/idl_$(1)/$(CONFIG)

.PHONY: all snapshot $(addprefix unit-,$(UNIT))
all: $(addprefix unit-,$(UNIT))
	@for u in $(UNIT); do \
	  cat $(call reports,$$u)/unit_summary_synth.txt \
	    $(call reports,$$u)/unit_summary_floorplan.txt; \
	done

snapshot:
	@mkdir -p $(SYN_WORK)
ifeq ($(SNAPSHOT),1)
	rm -rf $(SYN_SRC)
	cp -a rtl $(SYN_SRC)
	git rev-parse HEAD > $(SYN_SRC).HEAD
	git status --porcelain -- rtl > $(SYN_SRC).status
else
	@test -f $(SYN_SRC)/idl_dts.f || { echo "synth-unit: no RTL copy in $(SYN_SRC)"; exit 1; }
endif

$(addprefix unit-,$(UNIT)): unit-%: snapshot
	@test "$(origin params_$*)" != undefined || { echo "synth-unit: unknown unit $*"; exit 1; }
	$(call orfs,$*) synth
	$(call orfs,$*) synth-report
	$(call orfs,$*) floorplan
	for s in synth floorplan; do \
	  $(call orfs,$*) run RUN_SCRIPT=$(abspath syn/unit_sta.tcl) RUN_LOG_NAME_STEM=unit_sta_$$s \
	    SYN_STA_STAGE=$$s || exit 1; \
	done
