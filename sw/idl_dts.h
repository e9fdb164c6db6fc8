/*
 * idl_dts.h: small driver for the Idyll-DTS debug and trace subsystem.
 *
 * The driver reaches the block's register space (doc/registers.rst) either through a
 * caller-supplied 32-bit MMIO base or through a pair of read/write functions, so that a
 * debugger or a testbench can supply the accesses. It discovers the configuration, starts a
 * capture into the on-chip sink, raises a software trigger, stops with a flush and reads the
 * sink out oldest word first. The stream it returns is defined in doc/stream.rst.
 *
 * C99, freestanding: only <stdint.h> and <stddef.h>, no dynamic memory. Every function
 * returns IDL_OK or a negative idl_status_t code. The driver holds no global state; one
 * idl_dev_t per block instance, not shared between threads without a lock.
 */
#ifndef IDL_DTS_H
#define IDL_DTS_H

#include <stddef.h>
#include <stdint.h>

#include "include/idl_dts_regs.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Return codes */
typedef enum {
  IDL_OK             = 0,
  IDL_ERR_PARAM      = -1,   /* null pointer or argument out of range */
  IDL_ERR_BUS        = -2,   /* the read or write function reported an error (PSLVERR) */
  IDL_ERR_ID         = -3,   /* ID register is not IDL_ID_VALUE */
  IDL_ERR_VERSION    = -4,   /* major version not supported by this driver */
  IDL_ERR_CONFIG     = -5,   /* discovery registers out of range or inconsistent */
  IDL_ERR_NOT_PROBED = -6,   /* idl_probe() has not succeeded on this device */
  IDL_ERR_TIMEOUT    = -7,   /* a bounded poll ran out */
  IDL_ERR_BUSY       = -8,   /* the sink is still capturing */
  IDL_ERR_STATE      = -9,   /* the sink is not enabled, so there is nothing to stop */
  IDL_ERR_NOSPACE    = -10,  /* the caller's buffer is too small */
  IDL_ERR_REFUSED    = -11,  /* authentication: the command was refused (CMD_ERR) */
  IDL_ERR_LOCKOUT    = -12,  /* authentication: the lock-out delay runs */
  IDL_ERR_AUTH       = -13   /* authentication: the response did not match */
} idl_status_t;

/*
 * Register access functions. addr is the byte address inside the block's register space
 * (0 to IDL_REG_SPACE_BYTES - 1, word aligned). Return 0 on success, nonzero on an error
 * response (for example PSLVERR seen by a debugger); the driver then returns IDL_ERR_BUS.
 */
typedef int (*idl_read_fn)(void *ctx, uint32_t addr, uint32_t *value);
typedef int (*idl_write_fn)(void *ctx, uint32_t addr, uint32_t value);

/* Configuration discovered from frame 0 and the sink frame */
typedef struct {
  uint32_t id;                /* ID */
  uint32_t version;           /* VERSION */
  uint32_t cfg0;              /* CFG0, raw */
  uint32_t cfg1;              /* CFG1, raw */
  uint32_t cfg2;              /* CFG2, raw */
  uint32_t sink_bytes;        /* SINK_BYTES */
  uint32_t sink_depth;        /* SINK_DEPTH: FUNNEL_W words in the on-chip sink */
  uint32_t num_cores;         /* NUM_CORES */
  uint32_t retire_width;      /* RETIRE_WIDTH */
  uint32_t num_taps;          /* NUM_TAPS */
  uint32_t num_sources;       /* funnel inputs, NUM_CORES + NUM_TAPS + 1 */
  uint32_t max_outstanding;   /* MAX_OUTSTANDING */
  uint32_t dict_entries;      /* DICT_ENTRIES */
  uint32_t funnel_bytes;      /* FUNNEL_W / 8: 4 or 8 */
  uint32_t funnel_w;          /* FUNNEL_W: 32 or 64 */
  uint32_t hist_bins;         /* HIST_BINS */
  uint32_t num_cmp;           /* comparators */
  uint32_t num_cnt;           /* trigger counters */
  uint32_t num_seq;           /* sequencer states */
  uint32_t num_cti_ch;        /* cross-trigger channels */
  uint32_t num_win;           /* address windows per tap */
} idl_info_t;

/* One block instance. Fill with idl_init_mmio() or idl_init_ops(), then call idl_probe(). */
typedef struct {
  volatile uint32_t *base;    /* MMIO base, used when read/write are null */
  idl_read_fn        read;    /* optional access functions */
  idl_write_fn       write;
  void              *ctx;     /* passed to read and write */
  uint32_t           poll_limit;  /* default bound of every poll loop, in register reads */
  int                probed;  /* nonzero after a successful idl_probe() */
  idl_info_t         info;    /* valid when probed */
} idl_dev_t;

#define IDL_POLL_LIMIT_DEFAULT  100000u

/* Per-core settings of the instruction trace encoder (frame 16 + i) */
typedef struct {
  uint8_t  enable;            /* ITE_CTRL.EN */
  uint16_t sync_period;       /* ITE_SYNC_PERIOD: events between SYNCs, 0 disables */
  uint16_t idle_close;        /* ITE_IDLE_CLOSE: core cycles before an open message closes */
} idl_ite_cfg_t;

/* Capture settings; idl_capture_cfg_default() fills the reset values */
typedef struct {
  uint32_t sink_mode;         /* IDL_SINK_MODE_* */
  uint32_t post_count;        /* SINK_POST_COUNT: words after the trigger (modes 1, 2) */
  uint32_t threshold;         /* SINK_THRESHOLD: fill level in words, at most the depth */
  uint32_t fun_src_en;        /* FUN_SRC_EN: bit k enables funnel input k */
  uint8_t  fun_weight[IDL_MAX_SOURCES];  /* FUN_WEIGHTn: words per round of input k */
  uint8_t  fun_group_inst;    /* FUN_GROUP_WEIGHT: instruction group */
  uint8_t  fun_group_bus;     /* FUN_GROUP_WEIGHT: bus group */
  uint8_t  fun_group_sys;     /* FUN_GROUP_WEIGHT: system group */
  uint16_t fun_sync_period;   /* FUN_SYNC_PERIOD: bytes between sync frames */
  idl_ite_cfg_t ite[IDL_MAX_CORES];  /* encoder of core i, for i < NUM_CORES */
} idl_capture_cfg_t;

/* Where the captured words are in the sink, from SINK_STATUS, SINK_WPTR, SINK_TRIG_PTR */
typedef struct {
  uint32_t status;            /* SINK_STATUS, raw */
  uint32_t wptr;              /* SINK_WPTR */
  uint32_t trig_ptr;          /* SINK_TRIG_PTR, raw (pointer and wrapped flag) */
  uint32_t oldest;            /* index of the oldest valid word */
  uint32_t words;             /* number of valid FUNNEL_W words */
  uint32_t reads_per_word;    /* SINK_RDATA reads per word: 1 (FUNNEL_W 32) or 2 (64) */
  uint32_t words32;           /* 32-bit values for the whole buffer: words * reads_per_word */
  int      trig_valid;        /* the trigger point lies inside the valid words */
  uint32_t trig_index;        /* words before the trigger point, counted from the oldest */
} idl_sink_layout_t;

/* Setup */
idl_status_t idl_init_mmio(idl_dev_t *dev, volatile uint32_t *base);
idl_status_t idl_init_ops(idl_dev_t *dev, idl_read_fn read, idl_write_fn write, void *ctx);

/* Raw register access; addr is a byte address, e.g. IDL_REG_ADDR(IDL_FRAME_SINK, ...) */
idl_status_t idl_reg_read(idl_dev_t *dev, uint32_t addr, uint32_t *value);
idl_status_t idl_reg_write(idl_dev_t *dev, uint32_t addr, uint32_t value);

/* Discovery: reads ID, VERSION, CFG0..2, SINK_BYTES and SINK_DEPTH into dev->info and checks
 * them; dev->info is valid while dev->probed is nonzero. */
idl_status_t idl_probe(idl_dev_t *dev);

/* Capture */
idl_status_t idl_capture_cfg_default(const idl_dev_t *dev, idl_capture_cfg_t *cfg);
idl_status_t idl_capture_start(idl_dev_t *dev, const idl_capture_cfg_t *cfg);
idl_status_t idl_sw_trigger(idl_dev_t *dev);
idl_status_t idl_capture_stop(idl_dev_t *dev, uint32_t max_polls);
idl_status_t idl_capture_wait_stopped(idl_dev_t *dev, uint32_t max_polls);
idl_status_t idl_capture_disable(idl_dev_t *dev, uint32_t max_polls);

/* Readout, oldest word first; with FUNNEL_W 64 each word is two values, bits [31:0] first */
idl_status_t idl_sink_layout(idl_dev_t *dev, idl_sink_layout_t *layout);
idl_status_t idl_sink_read_range(idl_dev_t *dev, const idl_sink_layout_t *layout,
                                 uint32_t first_word, uint32_t num_words,
                                 uint32_t *buf, size_t buf_len32);
idl_status_t idl_sink_read(idl_dev_t *dev, uint32_t *buf, size_t buf_len32,
                           size_t *out_len32);

/* Timestamp: reads TS_VALUE_LO, then TS_VALUE_HI (captured by that read) */
idl_status_t idl_ts_read(idl_dev_t *dev, uint64_t *ts);

/*
 * Debug authentication (frame 11, doc/auth.rst). These functions need no idl_probe(): a
 * locked debug-access path reaches only frames 0 and 11. The driver never holds the key: the
 * response comes from the caller's function (a key server, a secure element), given the 13
 * message bytes; it returns 0 and the SipHash-2-4 value of the message under the device key,
 * as the little-endian 64-bit integer of the 8 output bytes, or nonzero to give up.
 */
typedef int (*idl_auth_resp_fn)(void *ctx, const uint8_t msg[IDL_AUTH_MSG_BYTES],
                                uint64_t *response);

/* AUTH_STATUS, raw */
idl_status_t idl_auth_status(idl_dev_t *dev, uint32_t *status);
/* Builds the message {nonce, device ID, level} of doc/auth.rst, bytes 0 to 12 */
void idl_auth_message(uint64_t nonce, uint32_t devid, uint32_t level,
                      uint8_t msg[IDL_AUTH_MSG_BYTES]);
/* Requests a challenge and waits (bounded) for the nonce */
idl_status_t idl_auth_challenge(idl_dev_t *dev, uint32_t max_polls, uint64_t *nonce);
/* Writes the response and SUBMIT with the level, waits for the outcome: IDL_OK on success,
 * IDL_ERR_AUTH on failure, IDL_ERR_REFUSED or IDL_ERR_LOCKOUT when not accepted */
idl_status_t idl_auth_submit(idl_dev_t *dev, uint64_t response, uint32_t level,
                             uint32_t max_polls);
/* The whole unlock sequence: challenge, message, the caller's response, submission */
idl_status_t idl_auth_unlock(idl_dev_t *dev, uint32_t level, idl_auth_resp_fn resp_fn,
                             void *ctx, uint32_t max_polls);
/* Returns the debug-access path to locked */
idl_status_t idl_auth_relock(idl_dev_t *dev);

#ifdef __cplusplus
}
#endif

#endif /* IDL_DTS_H */
