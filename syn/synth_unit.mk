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

cfg_params = $(shell sed -e ':a' -e '/\\$$/N; s/\\\n//; ta' cfg/$(CONFIG).mk | \
  sed -n 's/^CFG_PARAMS *:= *//p')
cfg_param = $(patsubst $(1)=%,%,$(filter $(1)=%,$(cfg_params)))

params_ite    = RETIRE_WIDTH $(call cfg_param,RETIRE_WIDTH) \
                DICT_ENTRIES $(call cfg_param,DICT_ENTRIES)
params_funnel = NUM_CORES $(call cfg_param,NUM_CORES) NUM_TAPS $(call cfg_param,NUM_TAPS) \
                W $(call cfg_param,FUNNEL_W)
params_pktz   = W $(call cfg_param,FUNNEL_W)
# The FIFO's word width and depth follow from FUNNEL_W as in idl_src_link (flat wrapper).
params_fifo_async = FUNNEL_W $(call cfg_param,FUNNEL_W)
params_sink_sram  = W $(call cfg_param,FUNNEL_W) SINK_BYTES $(call cfg_param,SINK_BYTES)
params_sink_mem   = W $(call cfg_param,FUNNEL_W)
# The FIFOs' read sides on the funnel, as assembled (every funnel input built).
params_fifo_funnel = $(params_funnel)
# The timestamp receiver has no parameter; the Gray synchronizer at the timestamp's width,
# to compare with idl_ts_sync (both convert 48 bits in one stage).
params_ts_sync   =
# The timestamp generator with the cross-die link and its registers.
params_ts_gen    = TS_LINK 1
params_sync_gray = W 48
# The trigger unit with all its slices, and one core-domain comparator slice alone.
params_trig     = NUM_CORES $(call cfg_param,NUM_CORES) NUM_TAPS $(call cfg_param,NUM_TAPS) \
                  RETIRE_WIDTH $(call cfg_param,RETIRE_WIDTH)
params_trig_cmp = LANES $(call cfg_param,RETIRE_WIDTH)
# The tap capture register with the outstanding tracker; the performance monitor.
params_axi_tracker = MAX_OUTSTANDING $(call cfg_param,MAX_OUTSTANDING)
params_pmu         = HIST_BINS $(call cfg_param,HIST_BINS)
# The bus trace encoder alone, behind a flat copy of the capture register and the events.
params_bte         = MAX_OUTSTANDING $(call cfg_param,MAX_OUTSTANDING) \
                     DICT_ENTRIES $(call cfg_param,DICT_ENTRIES)
# The cross-trigger hub; the run control of one core with its crossings.
params_ctm       = NUM_CORES $(call cfg_param,NUM_CORES) NUM_TAPS $(call cfg_param,NUM_TAPS)
params_runctl    = RETIRE_WIDTH $(call cfg_param,RETIRE_WIDTH)
# The power and clock controller, alone behind its flat-port top.
params_pwr       = NUM_CORES $(call cfg_param,NUM_CORES) NUM_TAPS $(call cfg_param,NUM_TAPS) \
                   RETIRE_WIDTH $(call cfg_param,RETIRE_WIDTH)
# The debug-access unit (TAP, port, frame 9) has no configuration parameter.
params_jtag      =
# The debug authentication unit (lock machine, SipHash-2-4, frame 11) has none either.
params_auth      =
# The trace port with the replicator in front (flat wrapper); TP_MAX_W from the configuration
# when it names one, else 16 in main and 4 in smallest.
tp_max_w         = $(or $(call cfg_param,TP_MAX_W),$(if $(filter smallest,$(CONFIG)),4,16))
params_tport     = W $(call cfg_param,FUNNEL_W) TP_MAX_W $(tp_max_w)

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
