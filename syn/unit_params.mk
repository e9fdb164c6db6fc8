# Unit parameters from a shipped configuration, shared by make synth-unit (syn/synth_unit.mk)
# and make pnr (syn/pnr.mk). CONFIG names the file in cfg/; params_<unit> gives the top
# parameters of each unit's flow run as name-value pairs.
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
# to compare with idl_ts_sync (which converts its 48 bits in two stages, this one in one).
params_ts_sync   =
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
# The timestamp generator with the cross-die link and its registers.
params_ts_gen    = TS_LINK 1
# The trace port with the replicator in front (flat wrapper); TP_MAX_W from the configuration.
params_tport     = W $(call cfg_param,FUNNEL_W) TP_MAX_W $(call cfg_param,TP_MAX_W)

# The whole subsystem idl_dts: every parameter of the configuration.
params_dts = $(subst =, ,$(cfg_params))
# The per-domain blocks of idl_dts (rtl/top/idl_<x>_dom.sv), laid out by make pnr.
params_core_dom  = RETIRE_WIDTH $(call cfg_param,RETIRE_WIDTH) \
                   DICT_ENTRIES $(call cfg_param,DICT_ENTRIES) W $(call cfg_param,FUNNEL_W)
params_tap_dom   = MAX_OUTSTANDING $(call cfg_param,MAX_OUTSTANDING) \
                   DICT_ENTRIES $(call cfg_param,DICT_ENTRIES) W $(call cfg_param,FUNNEL_W) \
                   HIST_BINS $(call cfg_param,HIST_BINS)
params_trace_dom = NUM_CORES $(call cfg_param,NUM_CORES) NUM_TAPS $(call cfg_param,NUM_TAPS) \
                   W $(call cfg_param,FUNNEL_W) SINK_BYTES $(call cfg_param,SINK_BYTES) \
                   TP_MAX_W $(call cfg_param,TP_MAX_W)
params_msink_dom = W $(call cfg_param,FUNNEL_W)
params_dbg_dom   =
params_ctrl_dom  = NUM_CORES $(call cfg_param,NUM_CORES) \
                   RETIRE_WIDTH $(call cfg_param,RETIRE_WIDTH) \
                   NUM_TAPS $(call cfg_param,NUM_TAPS) \
                   MAX_OUTSTANDING $(call cfg_param,MAX_OUTSTANDING) \
                   DICT_ENTRIES $(call cfg_param,DICT_ENTRIES) \
                   FUNNEL_W $(call cfg_param,FUNNEL_W) SINK_BYTES $(call cfg_param,SINK_BYTES) \
                   HIST_BINS $(call cfg_param,HIST_BINS)
