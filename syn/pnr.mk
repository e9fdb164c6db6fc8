# make pnr: the stock OpenROAD flow on ASAP7 from RTL to routed layout on units of a shipped
# configuration (doc/synthesis.rst, placed and routed units). Called by the top Makefile.
#   PNR_UNIT=...          units to lay out, in this order (default: the per-domain blocks of
#                         idl_dts, the largest first by the synthesized cell counts of their
#                         parts; each repeated block, one per core or tap, once)
#   CONFIG=smallest       shipped configuration whose parameters are used
#   PNR_BUILD=build/pnr   build folder, the flow's work folder
#   NUM_CORES=4           threads of each flow step
#   SNAPSHOT=0            reuse the RTL copy in <PNR_BUILD>/src
# Steps per unit: the flow's synth to finish (syn/pnr_config.mk, syn/idl_dts.sdc), then
# syn/pnr_sta.tcl on the final layout with its extracted parasitics (per corner and clock),
# then syn/pnr_check.py, which fails on a missing report, an unparsed line or a violation.
ifeq ($(strip $(FLOW_HOME)),)
  $(error FLOW_HOME is not set: it must name the OpenROAD flow's flow folder)
endif

PNR_UNIT  ?= tap_dom ctrl_dom core_dom msink_dom trace_dom dbg_dom
CONFIG    ?= smallest
PNR_BUILD ?= build/pnr
NUM_CORES ?= 4
SNAPSHOT  ?= 1
PNR_WORK  := $(abspath $(PNR_BUILD))
SYN_SRC   := $(PNR_WORK)/src
export TMPDIR := /tmp

include syn/unit_params.mk

orfs = env -u MAKEFLAGS -u MFLAGS -u MAKEOVERRIDES $(MAKE) --no-print-directory \
  -C $(PNR_WORK) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/pnr_config.mk) \
  PNR_UNIT=$(1) WORK_HOME=$(PNR_WORK) FLOW_VARIANT=$(CONFIG) SYN_SRC=$(SYN_SRC) \
  UNIT_PARAMS='$(params_$(1))' NUM_CORES=$(NUM_CORES)
reports = $(PNR_WORK)/reports/asap7/idl_$(1)/$(CONFIG)
logs    = $(PNR_WORK)/logs/asap7/idl_$(1)/$(CONFIG)

.PHONY: all snapshot $(addprefix pnr-,$(PNR_UNIT)) $(addprefix check-,$(PNR_UNIT))
all: $(addprefix check-,$(PNR_UNIT))

snapshot:
	@mkdir -p $(PNR_WORK)
ifeq ($(SNAPSHOT),1)
	rm -rf $(SYN_SRC)
	cp -a rtl $(SYN_SRC)
	git rev-parse HEAD > $(SYN_SRC).HEAD
	git status --porcelain -- rtl syn > $(SYN_SRC).status
else
	@test -f $(SYN_SRC)/idl_dts.f || { echo "pnr: no RTL copy in $(SYN_SRC)"; exit 1; }
endif

# Units run one after the other (each flow step uses NUM_CORES threads).
$(addprefix pnr-,$(PNR_UNIT)): pnr-%: snapshot
	@test -f syn/idl_$*.mk -o -f rtl/top/idl_$*.sv || { echo "pnr: no unit $*"; exit 1; }
	@test "$(origin params_$*)" != undefined || { echo "pnr: no parameters for unit $*"; exit 1; }
	@mkdir -p $(call reports,$*)
	date +%s > $(call reports,$*)/pnr_start.txt
	$(call orfs,$*) finish
	$(call orfs,$*) run RUN_SCRIPT=$(abspath syn/pnr_sta.tcl) RUN_LOG_NAME_STEM=pnr_sta
	date +%s > $(call reports,$*)/pnr_end.txt

$(addprefix check-,$(PNR_UNIT)): check-%: pnr-%
	python3 syn/pnr_check.py --reports $(call reports,$*) --logs $(call logs,$*)
