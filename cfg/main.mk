# Shipped configuration "main" (quad-cluster edge): top-level parameters of idl_dts.
CFG_PARAMS := NUM_CORES=4 RETIRE_WIDTH=2 NUM_TAPS=4 MAX_OUTSTANDING=16 DICT_ENTRIES=16 \
              FUNNEL_W=64 SINK_BYTES=32768 HIST_BINS=16 \
              TP_MAX_W=16 DTRACE=1 TS_LINK=1 AUTH=1
