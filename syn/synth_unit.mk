# make synth-unit: synthesis and pre-placement timing of single units with the OpenROAD flow
# on ASAP7 (doc/synthesis.rst, per-unit timing). Called by the top Makefile.
#   UNIT=ite|funnel       units to run (default both)
#   CONFIG=main|smallest  shipped configuration whose parameters are used (default main)
#   SNAPSHOT=0            reuse the RTL copy in build/syn/src instead of copying rtl/ again
# Steps per unit: the flow's synth, synth-report (post-synthesis timing), floorplan (with its
# setup repair by sizing), then syn/unit_sta.tcl on both results for per-corner figures.
ifeq ($(strip $(FLOW_HOME)),)
  $(error FLOW_HOME is not set: it must name the OpenROAD flow's flow folder)
endif

UNIT     ?= ite funnel
CONFIG   ?= main
SNAPSHOT ?= 1
SYN_BUILD := $(abspath build/syn)
SYN_SRC   := $(SYN_BUILD)/src
export TMPDIR := /tmp

cfg_params = $(shell sed -e ':a' -e '/\\$$/N; s/\\\n//; ta' cfg/$(CONFIG).mk | \
  sed -n 's/^CFG_PARAMS *:= *//p')
cfg_param = $(patsubst $(1)=%,%,$(filter $(1)=%,$(cfg_params)))

params_ite    = RETIRE_WIDTH $(call cfg_param,RETIRE_WIDTH) \
                DICT_ENTRIES $(call cfg_param,DICT_ENTRIES)
params_funnel = NUM_CORES $(call cfg_param,NUM_CORES) NUM_TAPS $(call cfg_param,NUM_TAPS) \
                W $(call cfg_param,FUNNEL_W)

# The flow runs in build/syn with its work folder there; MAKEFLAGS of this build stay out.
orfs = env -u MAKEFLAGS -u MFLAGS -u MAKEOVERRIDES $(MAKE) --no-print-directory \
  -C $(SYN_BUILD) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/idl_$(1).mk) \
  WORK_HOME=$(SYN_BUILD) FLOW_VARIANT=$(CONFIG) SYN_SRC=$(SYN_SRC) \
  UNIT_PARAMS='$(params_$(1))'
reports = $(SYN_BUILD)/reports/asap7/idl_$(1)/$(CONFIG)

.PHONY: all snapshot $(addprefix unit-,$(UNIT))
all: $(addprefix unit-,$(UNIT))
	@for u in $(UNIT); do \
	  cat $(call reports,$$u)/unit_summary_synth.txt \
	    $(call reports,$$u)/unit_summary_floorplan.txt; \
	done

snapshot:
	@mkdir -p $(SYN_BUILD)
ifeq ($(SNAPSHOT),1)
	rm -rf $(SYN_SRC)
	cp -a rtl $(SYN_SRC)
	git rev-parse HEAD > $(SYN_SRC).HEAD
	git status --porcelain -- rtl > $(SYN_SRC).status
else
	@test -f $(SYN_SRC)/idl_dts.f || { echo "synth-unit: no RTL copy in $(SYN_SRC)"; exit 1; }
endif

$(addprefix unit-,$(UNIT)): unit-%: snapshot
	@test -n "$(params_$*)" || { echo "synth-unit: unknown unit $*"; exit 1; }
	$(call orfs,$*) synth
	$(call orfs,$*) synth-report
	$(call orfs,$*) floorplan
	for s in synth floorplan; do \
	  $(call orfs,$*) run RUN_SCRIPT=$(abspath syn/unit_sta.tcl) RUN_LOG_NAME_STEM=unit_sta_$$s \
	    SYN_STA_STAGE=$$s || exit 1; \
	done
