# Shipped configuration "smallest" (single-core bring-up): top-level parameters of idl_dts.
CFG_PARAMS := NUM_CORES=1 RETIRE_WIDTH=1 NUM_TAPS=1 MAX_OUTSTANDING=4 DICT_ENTRIES=4 \
              FUNNEL_W=32 SINK_BYTES=4096 HIST_BINS=4 \
              TP_MAX_W=4 DTRACE=0 TS_LINK=1 AUTH=1
