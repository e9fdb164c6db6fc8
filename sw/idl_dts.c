/*
 * idl_dts.c: driver for the Idyll-DTS debug and trace subsystem (see idl_dts.h).
 *
 * Ordering. With plain MMIO every access is a volatile 32-bit load or store, issued in
 * program order; a system that maps the block into a region with weaker ordering supplies
 * read/write functions with the fences it needs. Accesses to the trace-domain frames
 * (timestamp, funnel, sink) and the core-domain frames (encoders) cross a register bridge:
 * PREADY stays low until the access has completed in that domain, so a write is in effect
 * when the next access starts. An access to a domain whose clock is stopped answers PSLVERR
 * after BRIDGE_TIMEOUT; only the read/write functions can report that to the driver.
 */
#include "idl_dts.h"

/* Register addresses inside the block */
#define ID_REG(ofs)      ((uint32_t)IDL_REG_ADDR(IDL_FRAME_ID, (ofs)))
#define TS_REG(ofs)      ((uint32_t)IDL_REG_ADDR(IDL_FRAME_TS, (ofs)))
#define FUN_REG(ofs)     ((uint32_t)IDL_REG_ADDR(IDL_FRAME_FUNNEL, (ofs)))
#define SINK_REG(ofs)    ((uint32_t)IDL_REG_ADDR(IDL_FRAME_SINK, (ofs)))
#define ITE_REG(i, ofs)  ((uint32_t)IDL_REG_ADDR(IDL_FRAME_ITE(i), (ofs)))

/* Limits of the discovery fields (doc/architecture.rst, "Configurations") */
#define CFG_MAX_RETIRE_WIDTH     2u
#define CFG_MAX_OUTSTANDING      16u
#define CFG_MIN_DICT_ENTRIES     2u
#define CFG_MAX_DICT_ENTRIES     64u
#define CFG_MIN_HIST_BINS        2u
#define CFG_MAX_HIST_BINS        16u
#define CFG_MIN_LOG2_SINK_BYTES  10u   /* at least 1 KiB */
#define CFG_MAX_LOG2_SINK_BYTES  30u
#define DRIVER_VERSION_MAJOR     1u

/* ------------------------------------------------------------------------------------------
 * Access
 * ---------------------------------------------------------------------------------------- */
static idl_status_t rd(idl_dev_t *dev, uint32_t addr, uint32_t *value)
{
  if (dev->read != NULL) {
    return (dev->read(dev->ctx, addr, value) == 0) ? IDL_OK : IDL_ERR_BUS;
  }
  *value = dev->base[addr >> 2];
  return IDL_OK;
}

static idl_status_t wr(idl_dev_t *dev, uint32_t addr, uint32_t value)
{
  if (dev->write != NULL) {
    return (dev->write(dev->ctx, addr, value) == 0) ? IDL_OK : IDL_ERR_BUS;
  }
  dev->base[addr >> 2] = value;
  return IDL_OK;
}

static uint32_t polls_or_default(const idl_dev_t *dev, uint32_t max_polls)
{
  return (max_polls != 0u) ? max_polls : dev->poll_limit;
}

static int is_pow2(uint32_t v)
{
  return (v != 0u) && ((v & (v - 1u)) == 0u);
}

/* Poll register addr until (value & mask) == want, at most max_polls reads. */
static idl_status_t poll(idl_dev_t *dev, uint32_t addr, uint32_t mask, uint32_t want,
                         uint32_t max_polls)
{
  uint32_t n;
  for (n = 0u; n < max_polls; n++) {
    uint32_t v;
    idl_status_t rc = rd(dev, addr, &v);
    if (rc != IDL_OK) {
      return rc;
    }
    if ((v & mask) == want) {
      return IDL_OK;
    }
  }
  return IDL_ERR_TIMEOUT;
}

#define TRY(expr)                    \
  do {                               \
    idl_status_t try_rc_ = (expr);   \
    if (try_rc_ != IDL_OK) {         \
      return try_rc_;                \
    }                                \
  } while (0)

/* ------------------------------------------------------------------------------------------
 * Setup and raw access
 * ---------------------------------------------------------------------------------------- */
/* No structure assignment or initializer anywhere: the compiler would call memcpy or
 * memset, which a freestanding build does not have. dev->info is valid once probed. */
static void dev_clear(idl_dev_t *dev)
{
  dev->base = NULL;
  dev->read = NULL;
  dev->write = NULL;
  dev->ctx = NULL;
  dev->poll_limit = IDL_POLL_LIMIT_DEFAULT;
  dev->probed = 0;
}

idl_status_t idl_init_mmio(idl_dev_t *dev, volatile uint32_t *base)
{
  if ((dev == NULL) || (base == NULL)) {
    return IDL_ERR_PARAM;
  }
  dev_clear(dev);
  dev->base = base;
  return IDL_OK;
}

idl_status_t idl_init_ops(idl_dev_t *dev, idl_read_fn read, idl_write_fn write, void *ctx)
{
  if ((dev == NULL) || (read == NULL) || (write == NULL)) {
    return IDL_ERR_PARAM;
  }
  dev_clear(dev);
  dev->read = read;
  dev->write = write;
  dev->ctx = ctx;
  return IDL_OK;
}

static int dev_ok(const idl_dev_t *dev)
{
  return (dev != NULL) && ((dev->base != NULL) || ((dev->read != NULL) && (dev->write != NULL)));
}

static int addr_ok(uint32_t addr)
{
  return (addr < IDL_REG_SPACE_BYTES) && ((addr & 3u) == 0u);
}

idl_status_t idl_reg_read(idl_dev_t *dev, uint32_t addr, uint32_t *value)
{
  if (!dev_ok(dev) || (value == NULL) || !addr_ok(addr)) {
    return IDL_ERR_PARAM;
  }
  return rd(dev, addr, value);
}

idl_status_t idl_reg_write(idl_dev_t *dev, uint32_t addr, uint32_t value)
{
  if (!dev_ok(dev) || !addr_ok(addr)) {
    return IDL_ERR_PARAM;
  }
  return wr(dev, addr, value);
}

/* ------------------------------------------------------------------------------------------
 * Discovery
 * ---------------------------------------------------------------------------------------- */
static idl_status_t check_info(const idl_info_t *in)
{
  if ((in->num_cores < 1u) || (in->num_cores > IDL_MAX_CORES)) {
    return IDL_ERR_CONFIG;
  }
  if ((in->retire_width < 1u) || (in->retire_width > CFG_MAX_RETIRE_WIDTH)) {
    return IDL_ERR_CONFIG;
  }
  if ((in->num_taps < 1u) || (in->num_taps > IDL_MAX_TAPS)) {
    return IDL_ERR_CONFIG;
  }
  if (in->num_sources != in->num_cores + in->num_taps + 1u) {
    return IDL_ERR_CONFIG;
  }
  if ((in->max_outstanding < 1u) || (in->max_outstanding > CFG_MAX_OUTSTANDING)) {
    return IDL_ERR_CONFIG;
  }
  if (!is_pow2(in->dict_entries) || (in->dict_entries < CFG_MIN_DICT_ENTRIES) ||
      (in->dict_entries > CFG_MAX_DICT_ENTRIES)) {
    return IDL_ERR_CONFIG;
  }
  if ((in->funnel_bytes != 4u) && (in->funnel_bytes != 8u)) {
    return IDL_ERR_CONFIG;
  }
  if ((in->hist_bins < CFG_MIN_HIST_BINS) || (in->hist_bins > CFG_MAX_HIST_BINS)) {
    return IDL_ERR_CONFIG;
  }
  return IDL_OK;
}

idl_status_t idl_probe(idl_dev_t *dev)
{
  idl_info_t *in;
  uint32_t log2_sink;
  uint32_t depth_calc;

  if (!dev_ok(dev)) {
    return IDL_ERR_PARAM;
  }
  dev->probed = 0;
  in = &dev->info;

  TRY(rd(dev, ID_REG(IDL_ID), &in->id));
  if (in->id != IDL_ID_VALUE) {
    return IDL_ERR_ID;
  }
  TRY(rd(dev, ID_REG(IDL_VERSION), &in->version));
  if (IDL_GET(IDL_VERSION_MAJOR, in->version) != DRIVER_VERSION_MAJOR) {
    return IDL_ERR_VERSION;
  }
  TRY(rd(dev, ID_REG(IDL_CFG0), &in->cfg0));
  TRY(rd(dev, ID_REG(IDL_CFG1), &in->cfg1));
  TRY(rd(dev, ID_REG(IDL_CFG2), &in->cfg2));
  TRY(rd(dev, ID_REG(IDL_SINK_BYTES), &in->sink_bytes));

  in->num_cores       = IDL_GET(IDL_CFG0_NUM_CORES, in->cfg0);
  in->retire_width    = IDL_GET(IDL_CFG0_RETIRE_WIDTH, in->cfg0);
  in->num_taps        = IDL_GET(IDL_CFG0_NUM_TAPS, in->cfg0);
  in->num_sources     = IDL_GET(IDL_CFG0_NUM_SOURCES, in->cfg0);
  in->max_outstanding = IDL_GET(IDL_CFG0_MAX_OUTSTANDING, in->cfg0);
  in->dict_entries    = IDL_GET(IDL_CFG0_DICT_ENTRIES, in->cfg0);
  in->funnel_bytes    = IDL_GET(IDL_CFG1_FUNNEL_BYTES, in->cfg1);
  in->funnel_w        = in->funnel_bytes * 8u;
  in->hist_bins       = IDL_GET(IDL_CFG1_HIST_BINS, in->cfg1);
  in->num_cmp         = IDL_GET(IDL_CFG2_NUM_CMP, in->cfg2);
  in->num_cnt         = IDL_GET(IDL_CFG2_NUM_CNT, in->cfg2);
  in->num_seq         = IDL_GET(IDL_CFG2_NUM_SEQ, in->cfg2);
  in->num_cti_ch      = IDL_GET(IDL_CFG2_NUM_CTI_CH, in->cfg2);
  in->num_win         = IDL_GET(IDL_CFG2_NUM_WIN, in->cfg2);
  log2_sink           = IDL_GET(IDL_CFG1_LOG2_SINK_BYTES, in->cfg1);

  TRY(check_info(in));
  if ((log2_sink < CFG_MIN_LOG2_SINK_BYTES) || (log2_sink > CFG_MAX_LOG2_SINK_BYTES) ||
      (in->sink_bytes != (1ul << log2_sink))) {
    return IDL_ERR_CONFIG;
  }

  /* The first access to the trace domain: an error here says that domain does not answer. */
  TRY(rd(dev, SINK_REG(IDL_SINK_DEPTH), &in->sink_depth));
  depth_calc = in->sink_bytes >> ((in->funnel_bytes == 8u) ? 3u : 2u);
  if (in->sink_depth != depth_calc) {
    return IDL_ERR_CONFIG;
  }

  dev->probed = 1;
  return IDL_OK;
}

/* ------------------------------------------------------------------------------------------
 * Capture
 * ---------------------------------------------------------------------------------------- */
static idl_status_t need_probed(const idl_dev_t *dev)
{
  if (!dev_ok(dev)) {
    return IDL_ERR_PARAM;
  }
  return dev->probed ? IDL_OK : IDL_ERR_NOT_PROBED;
}

static uint32_t all_sources(const idl_dev_t *dev)
{
  return (1u << dev->info.num_sources) - 1u;
}

idl_status_t idl_capture_cfg_default(const idl_dev_t *dev, idl_capture_cfg_t *cfg)
{
  uint32_t k;
  TRY(need_probed(dev));
  if (cfg == NULL) {
    return IDL_ERR_PARAM;
  }
  cfg->sink_mode = IDL_SINK_MODE_CIRCULAR;
  cfg->post_count = 0u;
  cfg->threshold = dev->info.sink_depth;
  cfg->fun_src_en = all_sources(dev);
  for (k = 0u; k < IDL_MAX_SOURCES; k++) {
    cfg->fun_weight[k] = (k < dev->info.num_sources) ? (uint8_t)IDL_FUN_WEIGHT_RESET : 0u;
  }
  cfg->fun_group_inst = 8u;
  cfg->fun_group_bus = 4u;
  cfg->fun_group_sys = 1u;
  cfg->fun_sync_period = 1024u;
  for (k = 0u; k < IDL_MAX_CORES; k++) {
    cfg->ite[k].enable = (k < dev->info.num_cores) ? 1u : 0u;
    cfg->ite[k].sync_period = 1024u;
    cfg->ite[k].idle_close = 64u;
  }
  return IDL_OK;
}

static idl_status_t check_cfg(const idl_dev_t *dev, const idl_capture_cfg_t *cfg)
{
  uint32_t i;
  if (cfg->sink_mode > IDL_SINK_MODE_START_ON_TRIGGER) {
    return IDL_ERR_PARAM;
  }
  if (cfg->threshold > dev->info.sink_depth) {
    return IDL_ERR_PARAM;
  }
  if ((cfg->fun_src_en & ~all_sources(dev)) != 0u) {
    return IDL_ERR_PARAM;
  }
  for (i = dev->info.num_cores; i < IDL_MAX_CORES; i++) {
    if (cfg->ite[i].enable != 0u) {
      return IDL_ERR_PARAM;
    }
  }
  return IDL_OK;
}

/*
 * Bring the trace path to rest: encoders off, sink off, then the funnel runs with every
 * input enabled into the disabled sink (which discards) until FUN_STATUS.empty, and stops.
 * This empties the source FIFOs of an earlier session, so a new capture starts with the
 * funnel's sync frame. A packet an encoder still emits after its EN has cleared is not
 * covered here; a decoder ignores a source's packets until its first PKT_SYNC anyway.
 */
static idl_status_t quiesce(idl_dev_t *dev, uint32_t max_polls)
{
  uint32_t i;
  uint32_t status;
  for (i = 0u; i < dev->info.num_cores; i++) {
    TRY(wr(dev, ITE_REG(i, IDL_ITE_CTRL), 0u));
  }
  /* Read back through each core bridge so every disable has reached its domain. */
  for (i = 0u; i < dev->info.num_cores; i++) {
    TRY(rd(dev, ITE_REG(i, IDL_ITE_STATUS), &status));
  }
  TRY(wr(dev, SINK_REG(IDL_SINK_CTRL), 0u));
  TRY(wr(dev, FUN_REG(IDL_FUN_SRC_EN), all_sources(dev)));
  TRY(wr(dev, FUN_REG(IDL_FUN_CTRL), IDL_FUN_CTRL_EN_MASK));
  TRY(poll(dev, FUN_REG(IDL_FUN_STATUS), IDL_FUN_STATUS_EMPTY_MASK,
           IDL_FUN_STATUS_EMPTY_MASK, max_polls));
  TRY(wr(dev, FUN_REG(IDL_FUN_CTRL), 0u));
  return IDL_OK;
}

static idl_status_t program_sink(idl_dev_t *dev, const idl_capture_cfg_t *cfg)
{
  /* EN is 0 here: SINK_WPTR is writable and the write clears the wrapped flag. */
  TRY(wr(dev, SINK_REG(IDL_SINK_WPTR), 0u));
  TRY(wr(dev, SINK_REG(IDL_SINK_RPTR), 0u));
  TRY(wr(dev, SINK_REG(IDL_SINK_POST_COUNT), cfg->post_count));
  TRY(wr(dev, SINK_REG(IDL_SINK_THRESHOLD), cfg->threshold));
  TRY(wr(dev, SINK_REG(IDL_SINK_CTRL),
         IDL_SINK_CTRL_EN_MASK | IDL_PREP(IDL_SINK_CTRL_MODE, cfg->sink_mode)));
  return IDL_OK;
}

static idl_status_t program_funnel(idl_dev_t *dev, const idl_capture_cfg_t *cfg)
{
  uint32_t w[3] = {0u, 0u, 0u};
  uint32_t k;
  for (k = 0u; k < dev->info.num_sources; k++) {
    w[k >> 2] |= (uint32_t)cfg->fun_weight[k] << (IDL_FUN_WEIGHT_BITS * (k & 3u));
  }
  TRY(wr(dev, FUN_REG(IDL_FUN_SRC_EN), cfg->fun_src_en));
  TRY(wr(dev, FUN_REG(IDL_FUN_WEIGHT0), w[0]));
  TRY(wr(dev, FUN_REG(IDL_FUN_WEIGHT1), w[1]));
  TRY(wr(dev, FUN_REG(IDL_FUN_WEIGHT2), w[2]));
  TRY(wr(dev, FUN_REG(IDL_FUN_GROUP_WEIGHT),
         IDL_PREP(IDL_FUN_GROUP_WEIGHT_INST, cfg->fun_group_inst) |
         IDL_PREP(IDL_FUN_GROUP_WEIGHT_BUS, cfg->fun_group_bus) |
         IDL_PREP(IDL_FUN_GROUP_WEIGHT_SYS, cfg->fun_group_sys)));
  TRY(wr(dev, FUN_REG(IDL_FUN_SYNC_PERIOD), cfg->fun_sync_period));
  /* Enabling starts the stream with a sync frame, stored first since the sink is on. */
  TRY(wr(dev, FUN_REG(IDL_FUN_CTRL), IDL_FUN_CTRL_EN_MASK));
  return IDL_OK;
}

static idl_status_t program_encoders(idl_dev_t *dev, const idl_capture_cfg_t *cfg)
{
  uint32_t i;
  for (i = 0u; i < dev->info.num_cores; i++) {
    const idl_ite_cfg_t *c = &cfg->ite[i];
    if (c->enable == 0u) {
      continue;
    }
    TRY(wr(dev, ITE_REG(i, IDL_ITE_SYNC_PERIOD), c->sync_period));
    TRY(wr(dev, ITE_REG(i, IDL_ITE_IDLE_CLOSE), c->idle_close));
    TRY(wr(dev, ITE_REG(i, IDL_ITE_STATUS), IDL_ITE_STATUS_OVERFLOW_MASK));
    TRY(wr(dev, ITE_REG(i, IDL_ITE_CTRL), IDL_ITE_CTRL_EN_MASK));
  }
  return IDL_OK;
}

/*
 * Order: sink first, so that it stores the funnel's opening sync frame; funnel next, so that
 * no encoder fills its FIFO and overflows while the funnel is off; encoders last.
 */
idl_status_t idl_capture_start(idl_dev_t *dev, const idl_capture_cfg_t *cfg)
{
  TRY(need_probed(dev));
  if (cfg == NULL) {
    return IDL_ERR_PARAM;
  }
  TRY(check_cfg(dev, cfg));
  TRY(quiesce(dev, dev->poll_limit));
  TRY(program_sink(dev, cfg));
  TRY(program_funnel(dev, cfg));
  TRY(program_encoders(dev, cfg));
  return IDL_OK;
}

idl_status_t idl_sw_trigger(idl_dev_t *dev)
{
  TRY(need_probed(dev));
  return wr(dev, SINK_REG(IDL_SINK_TRIGGER), IDL_SINK_TRIGGER_SW_MASK);
}

idl_status_t idl_capture_wait_stopped(idl_dev_t *dev, uint32_t max_polls)
{
  TRY(need_probed(dev));
  return poll(dev, SINK_REG(IDL_SINK_STATUS), IDL_SINK_STATUS_STOPPED_MASK,
              IDL_SINK_STATUS_STOPPED_MASK, polls_or_default(dev, max_polls));
}

/*
 * SINK_CTRL.STOP flushes every source with SYNC (each encoder closes its message and writes
 * SYNC_END, the funnel pads and writes the last word) and then stops capture. A sink that
 * has already stopped (mode 1 or 2 after POST_COUNT) is left as it is.
 */
idl_status_t idl_capture_stop(idl_dev_t *dev, uint32_t max_polls)
{
  uint32_t status;
  uint32_t ctrl;
  TRY(need_probed(dev));
  TRY(rd(dev, SINK_REG(IDL_SINK_STATUS), &status));
  if ((status & IDL_SINK_STATUS_STOPPED_MASK) != 0u) {
    return IDL_OK;
  }
  TRY(rd(dev, SINK_REG(IDL_SINK_CTRL), &ctrl));
  if ((ctrl & IDL_SINK_CTRL_EN_MASK) == 0u) {
    return IDL_ERR_STATE;
  }
  ctrl &= IDL_SINK_CTRL_EN_MASK | IDL_SINK_CTRL_MODE_MASK;
  TRY(wr(dev, SINK_REG(IDL_SINK_CTRL), ctrl | IDL_SINK_CTRL_STOP_MASK));
  return idl_capture_wait_stopped(dev, max_polls);
}

idl_status_t idl_capture_disable(idl_dev_t *dev, uint32_t max_polls)
{
  TRY(need_probed(dev));
  return quiesce(dev, polls_or_default(dev, max_polls));
}

/* ------------------------------------------------------------------------------------------
 * Readout
 * ---------------------------------------------------------------------------------------- */

/*
 * Not wrapped: words 0 .. WPTR-1, oldest at 0. Wrapped: all DEPTH words, oldest at WPTR.
 * Trigger point (SINK_TRIG_PTR: first word written after the trigger, with the wrapped flag
 * after that cycle's write):
 *  - not wrapped: inside when the flag is clear and the pointer is at most WPTR;
 *  - wrapped, flag clear: the pointer had not wrapped at the trigger, so the point survives
 *    only when TRIG_PTR >= WPTR;
 *  - wrapped, flag set: the pointers cannot tell how often the buffer wrapped after the
 *    trigger; the driver assumes fewer than DEPTH words followed it (true in modes 1 and 2
 *    with POST_COUNT below DEPTH).
 */
idl_status_t idl_sink_layout(idl_dev_t *dev, idl_sink_layout_t *layout)
{
  uint32_t mask;
  uint32_t tptr;
  int twrap;
  int wrapped;
  idl_sink_layout_t *l = layout;

  TRY(need_probed(dev));
  if (layout == NULL) {
    return IDL_ERR_PARAM;
  }
  mask = dev->info.sink_depth - 1u;
  TRY(rd(dev, SINK_REG(IDL_SINK_STATUS), &l->status));
  TRY(rd(dev, SINK_REG(IDL_SINK_WPTR), &l->wptr));
  TRY(rd(dev, SINK_REG(IDL_SINK_TRIG_PTR), &l->trig_ptr));
  l->wptr &= mask;
  wrapped = (l->status & IDL_SINK_STATUS_WRAPPED_MASK) != 0u;
  l->oldest = wrapped ? l->wptr : 0u;
  l->words = wrapped ? dev->info.sink_depth : l->wptr;
  l->reads_per_word = dev->info.funnel_bytes >> 2;
  l->words32 = l->words * l->reads_per_word;

  tptr = IDL_GET(IDL_SINK_TRIG_PTR_PTR, l->trig_ptr) & mask;
  twrap = IDL_GET(IDL_SINK_TRIG_PTR_WRAPPED, l->trig_ptr) != 0u;
  l->trig_valid = 0;
  l->trig_index = 0u;
  if ((l->status & IDL_SINK_STATUS_TRIGGERED_MASK) != 0u) {
    if (!wrapped) {
      if (!twrap && (tptr <= l->wptr)) {
        l->trig_valid = 1;
        l->trig_index = tptr;
      }
    } else if (!twrap) {
      if (tptr >= l->wptr) {
        l->trig_valid = 1;
        l->trig_index = tptr - l->wptr;
      }
    } else {
      l->trig_valid = 1;
      l->trig_index = (tptr - l->wptr) & mask;
      if (l->trig_index == 0u) {
        l->trig_index = l->words;   /* no word followed the trigger */
      }
    }
  }
  return IDL_OK;
}

/*
 * Reads num_words words starting first_word words after the oldest into buf, each word as
 * reads_per_word 32-bit values, bits [31:0] first. Byte k of the stream in buf is
 * (buf[k / 4] >> (8 * (k % 4))) & 0xFF. Writing SINK_RPTR restarts at the low half; the read
 * of a word's last 32 bits advances SINK_RPTR with wrap.
 */
idl_status_t idl_sink_read_range(idl_dev_t *dev, const idl_sink_layout_t *layout,
                                 uint32_t first_word, uint32_t num_words,
                                 uint32_t *buf, size_t buf_len32)
{
  uint32_t n;
  uint32_t total;
  uint32_t rptr;

  TRY(need_probed(dev));
  if ((layout == NULL) || ((buf == NULL) && (num_words != 0u))) {
    return IDL_ERR_PARAM;
  }
  if ((layout->words > dev->info.sink_depth) ||
      (layout->reads_per_word != (dev->info.funnel_bytes >> 2))) {
    return IDL_ERR_PARAM;
  }
  if ((first_word > layout->words) || (num_words > layout->words - first_word)) {
    return IDL_ERR_PARAM;
  }
  if ((layout->status & IDL_SINK_STATUS_CAPTURING_MASK) != 0u) {
    return IDL_ERR_BUSY;
  }
  total = num_words * layout->reads_per_word;
  if (buf_len32 < (size_t)total) {
    return IDL_ERR_NOSPACE;
  }
  if (num_words == 0u) {
    return IDL_OK;
  }
  rptr = (layout->oldest + first_word) & (dev->info.sink_depth - 1u);
  TRY(wr(dev, SINK_REG(IDL_SINK_RPTR), rptr));
  for (n = 0u; n < total; n++) {
    TRY(rd(dev, SINK_REG(IDL_SINK_RDATA), &buf[n]));
  }
  return IDL_OK;
}

idl_status_t idl_sink_read(idl_dev_t *dev, uint32_t *buf, size_t buf_len32,
                           size_t *out_len32)
{
  idl_sink_layout_t l;
  TRY(need_probed(dev));
  if (out_len32 == NULL) {
    return IDL_ERR_PARAM;
  }
  *out_len32 = 0u;
  TRY(idl_sink_layout(dev, &l));
  if ((l.status & IDL_SINK_STATUS_CAPTURING_MASK) != 0u) {
    return IDL_ERR_BUSY;
  }
  if (buf_len32 < (size_t)l.words32) {
    *out_len32 = l.words32;
    return IDL_ERR_NOSPACE;
  }
  TRY(idl_sink_read_range(dev, &l, 0u, l.words, buf, buf_len32));
  *out_len32 = l.words32;
  return IDL_OK;
}

/* ------------------------------------------------------------------------------------------
 * Timestamp
 * ---------------------------------------------------------------------------------------- */
idl_status_t idl_ts_read(idl_dev_t *dev, uint64_t *ts)
{
  uint32_t lo;
  uint32_t hi;
  TRY(need_probed(dev));
  if (ts == NULL) {
    return IDL_ERR_PARAM;
  }
  /* The LO read captures [47:32] into HI, so the two halves belong to one value. */
  TRY(rd(dev, TS_REG(IDL_TS_VALUE_LO), &lo));
  TRY(rd(dev, TS_REG(IDL_TS_VALUE_HI), &hi));
  *ts = ((uint64_t)IDL_GET(IDL_TS_VALUE_HI_VALUE, hi) << 32) | lo;
  return IDL_OK;
}

/* ------------------------------------------------------------------------------------------
 * Debug authentication (frame 11)
 * ---------------------------------------------------------------------------------------- */
#define AUTH_REG(ofs) ((uint32_t)IDL_REG_ADDR(IDL_FRAME_AUTH, (ofs)))

idl_status_t idl_auth_status(idl_dev_t *dev, uint32_t *status)
{
  if (!dev_ok(dev) || (status == NULL)) {
    return IDL_ERR_PARAM;
  }
  return rd(dev, AUTH_REG(IDL_AUTH_STATUS), status);
}

void idl_auth_message(uint64_t nonce, uint32_t devid, uint32_t level,
                      uint8_t msg[IDL_AUTH_MSG_BYTES])
{
  unsigned i;
  for (i = 0u; i < 8u; i++) {
    msg[i] = (uint8_t)((nonce >> (8u * i)) & 0xFFu);
  }
  for (i = 0u; i < 4u; i++) {
    msg[8u + i] = (uint8_t)((devid >> (8u * i)) & 0xFFu);
  }
  msg[12] = (uint8_t)(level & 0xFFu);
}

idl_status_t idl_auth_challenge(idl_dev_t *dev, uint32_t max_polls, uint64_t *nonce)
{
  uint32_t st;
  uint32_t lo;
  uint32_t hi;
  if (!dev_ok(dev) || (nonce == NULL)) {
    return IDL_ERR_PARAM;
  }
  TRY(wr(dev, AUTH_REG(IDL_AUTH_CMD), IDL_AUTH_CMD_CHALLENGE_MASK));
  TRY(rd(dev, AUTH_REG(IDL_AUTH_STATUS), &st));
  if ((st & IDL_AUTH_STATUS_CMD_ERR_MASK) != 0u) {
    return ((st & IDL_AUTH_STATUS_LOCKOUT_MASK) != 0u) ? IDL_ERR_LOCKOUT : IDL_ERR_REFUSED;
  }
  /* No challenge without a fresh random value: RNG_WAIT until the RNG delivers one. */
  TRY(poll(dev, AUTH_REG(IDL_AUTH_STATUS), IDL_AUTH_STATUS_NONCE_VALID_MASK,
           IDL_AUTH_STATUS_NONCE_VALID_MASK, polls_or_default(dev, max_polls)));
  TRY(rd(dev, AUTH_REG(IDL_AUTH_NONCE_LO), &lo));
  TRY(rd(dev, AUTH_REG(IDL_AUTH_NONCE_HI), &hi));
  *nonce = ((uint64_t)hi << 32) | lo;
  return IDL_OK;
}

idl_status_t idl_auth_submit(idl_dev_t *dev, uint64_t response, uint32_t level,
                             uint32_t max_polls)
{
  uint32_t st;
  if (!dev_ok(dev) || ((level != IDL_AUTH_LEVEL_NONINV) && (level != IDL_AUTH_LEVEL_INV))) {
    return IDL_ERR_PARAM;
  }
  TRY(wr(dev, AUTH_REG(IDL_AUTH_RESP_LO), (uint32_t)(response & 0xFFFFFFFFu)));
  TRY(wr(dev, AUTH_REG(IDL_AUTH_RESP_HI), (uint32_t)(response >> 32)));
  TRY(wr(dev, AUTH_REG(IDL_AUTH_CMD),
         IDL_AUTH_CMD_SUBMIT_MASK | IDL_PREP(IDL_AUTH_CMD_LEVEL, level)));
  TRY(rd(dev, AUTH_REG(IDL_AUTH_STATUS), &st));
  if ((st & IDL_AUTH_STATUS_CMD_ERR_MASK) != 0u) {
    return ((st & IDL_AUTH_STATUS_LOCKOUT_MASK) != 0u) ? IDL_ERR_LOCKOUT : IDL_ERR_REFUSED;
  }
  TRY(poll(dev, AUTH_REG(IDL_AUTH_STATUS), IDL_AUTH_STATUS_BUSY_MASK, 0u,
           polls_or_default(dev, max_polls)));
  TRY(rd(dev, AUTH_REG(IDL_AUTH_STATUS), &st));
  if ((IDL_GET(IDL_AUTH_STATUS_RESULT, st) == IDL_AUTH_RESULT_OK)
      && (IDL_GET(IDL_AUTH_STATUS_LEVEL, st) == level)) {
    return IDL_OK;
  }
  return IDL_ERR_AUTH;
}

idl_status_t idl_auth_unlock(idl_dev_t *dev, uint32_t level, idl_auth_resp_fn resp_fn,
                             void *ctx, uint32_t max_polls)
{
  uint64_t nonce;
  uint64_t response;
  uint32_t devid;
  uint8_t  msg[IDL_AUTH_MSG_BYTES];
  if (!dev_ok(dev) || (resp_fn == NULL)) {
    return IDL_ERR_PARAM;
  }
  TRY(rd(dev, AUTH_REG(IDL_AUTH_DEVID), &devid));
  TRY(idl_auth_challenge(dev, max_polls, &nonce));
  idl_auth_message(nonce, devid, level, msg);
  if (resp_fn(ctx, msg, &response) != 0) {
    return IDL_ERR_AUTH;
  }
  return idl_auth_submit(dev, response, level, max_polls);
}

idl_status_t idl_auth_relock(idl_dev_t *dev)
{
  if (!dev_ok(dev)) {
    return IDL_ERR_PARAM;
  }
  return wr(dev, AUTH_REG(IDL_AUTH_CMD), IDL_AUTH_CMD_RELOCK_MASK);
}
