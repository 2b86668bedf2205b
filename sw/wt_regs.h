/* Walleye-T2T BAR0 registers, written from the register map of the interface specification. */
#ifndef WT_REGS_H
#define WT_REGS_H

#include <stdint.h>

#define WT_BAR0_SIZE 0x4000u

/* GLOBAL REGISTERS */
#define WT_REG_ID           0x0000u
#define WT_REG_CONTROL      0x0008u
#define WT_REG_STATUS       0x0010u
#define WT_REG_COMMIT       0x0018u
#define WT_REG_COMMIT_COUNT 0x0020u
#define WT_REG_ACTIVE       0x0028u
#define WT_REG_ORDER_ID     0x0030u
#define WT_REG_CAPS         0x0038u
#define WT_REG_KILL         0x0040u
#define WT_REG_LOADER       0x0048u
#define WT_REG_ARM(w)       (0x0080u + 8u * (w))   /* w = 0..3, rule 64w+i in bit i */
#define WT_REG_FILTER(i)    (0x0100u + 8u * (i))   /* i = 0..15 */
#define WT_REG_COUNTER(i)   (0x0200u + 8u * (i))   /* i = wt_counter index */
#define WT_REG_TW_ADDR      0x0400u
#define WT_REG_TW_DATA      0x0408u
#define WT_REG_TW_DATA_HI   0x040Cu                /* 4-byte write here issues the record */
#define WT_REG_EVENT_STATUS 0x0500u
#define WT_REG_EVENT_DATA(i) (0x0508u + 8u * (i))  /* i = 0..6, reading word 6 pops */

#define WT_ID_VALUE 0x5754325401000000ull  /* "WT2T", major 1, minor 0 */

/* Reset values. STATUS bits 1:0 and KILL bit 2 follow the line domain and the kill pin. Line
   registers (COMMIT_COUNT, ACTIVE, KILL state, ARM, counters 0 to 29) take theirs in a line
   reset, the others in a host reset. */
#define WT_CONTROL_RESET      0x0ull
#define WT_STATUS_RESET       0x0ull
#define WT_COMMIT_RESET       0x0ull
#define WT_COMMIT_COUNT_RESET 0x0ull
#define WT_ACTIVE_RESET       0x0ull
#define WT_ORDER_ID_RESET     0x0ull
#define WT_CAPS_RESET         0x0ull
#define WT_KILL_RESET         0x0ull
#define WT_LOADER_RESET       0x1ull   /* DISCARD set, nothing discarded */
#define WT_ARM_RESET          0x0ull
#define WT_FILTER_RESET       0x0ull
#define WT_COUNTER_RESET      0x0ull
#define WT_TW_ADDR_RESET      0x0ull
#define WT_TW_DATA_READ       0x0ull   /* TW_DATA always reads zero */
#define WT_EVENT_STATUS_RESET 0x0ull
#define WT_EVENT_DATA_RESET   0x0ull

#define WT_ARM_WORDS     4u
#define WT_FILTERS       16u
#define WT_COUNTER_SLOTS 64u

/* CONTROL */
#define WT_CONTROL_EVENT_DMA (1ull << 0)
#define WT_CONTROL_CAPTURE   (1ull << 1)

/* STATUS */
#define WT_STATUS_LINE_READY     (1ull << 0)
#define WT_STATUS_RULES_ENABLED  (1ull << 1)
#define WT_STATUS_COMMIT_PENDING (1ull << 2)
#define WT_STATUS_COMMIT_OVERRUN (1ull << 3)   /* write 1 to clear */
#define WT_STATUS_BAD_ACCESS     (1ull << 4)   /* write 1 to clear */

/* COMMIT record, wt_commit_t */
#define WT_COMMIT_TMPL     (1ull << 0)
#define WT_COMMIT_RULES    (1ull << 1)
#define WT_COMMIT_MAP      (1ull << 2)
#define WT_COMMIT_IMAGE    (1ull << 3)
#define WT_COMMIT_SETTINGS (1ull << 4)
#define WT_COMMIT_MASK     0x1Full

#define WT_COMMIT_COUNT_MASK 0xFFFFFFFFull

/* ACTIVE, wt_ver_t */
#define WT_ACTIVE_TMPL  (1ull << 0)
#define WT_ACTIVE_RULES (1ull << 1)
#define WT_ACTIVE_MAP   (1ull << 2)
#define WT_ACTIVE_IMAGE (1ull << 3)

/* CAPS */
#define WT_CAPS_STORY_SHIFT  0
#define WT_CAPS_STORY_MASK   0xFFull
#define WT_CAPS_SECOND_SHIFT 16
#define WT_CAPS_SECOND_MASK  0xFFFFull

/* KILL */
#define WT_KILL_SET    (1ull << 0)   /* write: set, read: kill active */
#define WT_KILL_ACTIVE (1ull << 0)
#define WT_KILL_CLEAR  (1ull << 1)
#define WT_KILL_PIN    (1ull << 2)

/* LOADER */
#define WT_LOADER_DISCARD         (1ull << 0)
#define WT_LOADER_RESUME          (1ull << 1)
#define WT_LOADER_DISCARDED_SHIFT 32
#define WT_LOADER_DISCARDED_MASK  0xFFFFFFFFull

/* FILTER entry, wt_filter_t */
#define WT_FILTER_GROUP_SHIFT 0
#define WT_FILTER_GROUP_MASK  0xFFFFFFFFull
#define WT_FILTER_PORT_SHIFT  32
#define WT_FILTER_PORT_MASK   0xFFFFull
#define WT_FILTER_FEED_SHIFT  48
#define WT_FILTER_FEED_MASK   0x3ull
#define WT_FILTER_LINES_SHIFT 50
#define WT_FILTER_LINES_MASK  0x3ull
#define WT_FILTER_VALID       (1ull << 52)

/* TABLE WINDOW AND TABLE-WRITE RECORDS */
#define WT_TW_ADDR_SHIFT  0
#define WT_TW_ADDR_MASK   0xFFFFull
#define WT_TW_TABLE_SHIFT 16
#define WT_TW_TABLE_MASK  0xFull
#define WT_TWR_VALID      (1ull << 63)   /* word 1 of the 16-byte H2C0 record */

enum wt_table {
  WT_TBL_MAP = 0,      /* addr = feed * 32 + word, byte value 8 * word + i in bits 8i+7..8i */
  WT_TBL_ROOT = 1,     /* addr = symbol */
  WT_TBL_D2 = 2,       /* addr = symbol * 2 (mask) or symbol * 2 + 1 (base) */
  WT_TBL_BUCKET = 3,   /* addr = bank * 2048 + bucket * 4 + way */
  WT_TBL_OUTPUT = 4,   /* addr = state */
  WT_TBL_RULE = 5,     /* addr = rule * 4 + word, word 0..2 */
  WT_TBL_TDESC = 6,    /* addr = template */
  WT_TBL_TDATA = 7,    /* addr = template * 16 + word, byte 0 in bits 63:56 */
  WT_TBL_COMMIT = 15
};

#define WT_TWR_MAP_ADDR(feed, word)         ((uint16_t)((feed) * 32u + (word)))
#define WT_TWR_D2_MASK_ADDR(symbol)         ((uint16_t)((symbol) * 2u))
#define WT_TWR_D2_BASE_ADDR(symbol)         ((uint16_t)((symbol) * 2u + 1u))
#define WT_TWR_BUCKET_ADDR(bank, bucket, way) ((uint16_t)((bank) * 2048u + (bucket) * 4u + (way)))
#define WT_TWR_RULE_ADDR(rule, word)        ((uint16_t)((rule) * 4u + (word)))
#define WT_TWR_TDATA_ADDR(tmpl, word)       ((uint16_t)((tmpl) * 16u + (word)))

/* Symbol map entry, wt_map_entry_t */
#define WT_MAP_SYMBOL_MASK  0x3Fu
#define WT_MAP_ACTION_SHIFT 6
enum wt_map_action { WT_ACT_EMIT = 0, WT_ACT_DROP = 1, WT_ACT_BLANK = 2, WT_ACT_CONT = 3 };

/* Bucket way, wt_way_t */
#define WT_WAY_NEXT_SHIFT   0
#define WT_WAY_SYMBOL_SHIFT 10
#define WT_WAY_STATE_SHIFT  16
#define WT_WAY_VALID        (1ull << 26)

/* Output list, wt_out_list_t: entry e in bits 9e+8..9e */
#define WT_OUT_SHIFT(e) (9u * (e))
#define WT_OUT_VALID    0x100ull
#define WT_OUT_ID_MASK  0xFFull

#define WT_HASH_SEED0 0x5A17u
#define WT_HASH_SEED1 0xC3E1u

/* Rule words; bit positions are within each 64-bit word */
#define WT_RULE0_TEMPLATE_SHIFT  0
#define WT_RULE0_TEMPLATE_MASK   0xFFull
#define WT_RULE0_CATEGORY_SHIFT  8        /* category_mask[55:0] */
#define WT_RULE1_CATEGORY_SHIFT  0        /* category_mask[63:56] */
#define WT_RULE1_CATEGORY_MASK   0xFFull
#define WT_RULE1_EXCLUDED_SHIFT(k) (8u + 9u * (k))    /* k = 0..1 */
#define WT_RULE1_REQUIRED_SHIFT(k) (26u + 9u * (k))   /* k = 0..3 */
#define WT_RULE_REF_VALID        0x100ull
#define WT_RULE_REF_ID_MASK      0xFFull
#define WT_RULE1_REARM           (1ull << 62)
#define WT_RULE1_AT_END          (1ull << 63)
#define WT_RULE2_ENABLE          (1ull << 0)

/* Template descriptor, wt_tmpl_desc_t */
#define WT_TDESC_TRIGGER_OFFSET_SHIFT  0
#define WT_TDESC_TRIGGER_EN            (1ull << 7)
#define WT_TDESC_STORY_ID_OFFSET_SHIFT 8
#define WT_TDESC_STORY_ID_EN           (1ull << 15)
#define WT_TDESC_ORDER_ID_OFFSET_SHIFT 16
#define WT_TDESC_ORDER_ID_EN           (1ull << 23)
#define WT_TDESC_OFFSET_MASK           0x7Full
#define WT_TDESC_LENGTH_SHIFT          24
#define WT_TDESC_LENGTH_MASK           0xFFull

/* EVENTS, read through the window or received on C2H0 with CONTROL.EVENT_DMA */
#define WT_EVENT_FIFO_RECORDS 256u
#define WT_EVENT_STATUS_COUNT_MASK 0x1FFull
#define WT_EVENT_WORDS 8u
#define WT_EVENT_RECORD_BYTES 64u   /* one record on C2H0 */

/* Word 0 of an event record */
#define WT_EV_CYCLE_SHIFT 0
#define WT_EV_CYCLE_MASK  0xFFFFull
#define WT_EV_DELAY_SHIFT 16
#define WT_EV_DELAY_MASK  0xFFFFull
#define WT_EV_TMPL_SHIFT  32
#define WT_EV_TMPL_MASK   0xFFull
#define WT_EV_RULE_SHIFT  40
#define WT_EV_RULE_MASK   0xFFull
#define WT_EV_STORY_SHIFT 48
#define WT_EV_STORY_MASK  0xFFull
#define WT_EV_FEED_SHIFT  56
#define WT_EV_FEED_MASK   0x3ull
#define WT_EV_LANE_SHIFT  58
#define WT_EV_LANE_MASK   0x1ull
#define WT_EV_KIND_SHIFT  59
#define WT_EV_KIND_MASK   0x1Full

/* Words 1 to 6 of an event record */
#define WT_EV_WORD_SEQ         1u
#define WT_EV_WORD_STORY_ID    2u
#define WT_EV_WORD_TOD_FRAME   3u
#define WT_EV_WORD_TOD_TRIGGER 4u
#define WT_EV_WORD_TOD_FIRE    5u
#define WT_EV_WORD_RECORD      6u

enum wt_event_kind {
  WT_EV_ORDER = 0,
  WT_EV_ORDER_LATE = 1,
  WT_EV_CUT = 2,
  WT_EV_CAP_STORY = 3,
  WT_EV_CAP_SECOND = 4,
  WT_EV_KILLED = 5,
  WT_EV_QUEUE_FULL = 6,
  WT_EV_RETRACTED = 7,
  WT_EV_UNRETRACTABLE = 8,
  WT_EV_GAP = 9,
  WT_EV_REVERT = 10,
  WT_EV_TRUNC = 11,
  WT_EV_LATE_HIT = 12,
  WT_EV_NO_CONTEXT = 13,
  WT_EV_LINE_RESET = 14
};

/* HEADLINE CAPTURE, records on C2H1 with CONTROL.CAPTURE */
#define WT_CAPTURE_UNIT_BYTES    32u   /* header, and headline padded to whole units */
#define WT_CAPTURE_HEADER_WORDS  4u
#define WT_CAPTURE_RECORD_MAX    288u  /* header and a 256-byte headline */
#define WT_CAPTURE_BYTES(w0)     ((unsigned)((w0) & 0x1FFull))
#define WT_CAPTURE_UNITS(w0)     ((unsigned)(((w0) >> 9) & 0x1Full))
#define WT_CAPTURE_LANE(w0)      ((unsigned)(((w0) >> 16) & 0x1ull))
#define WT_CAPTURE_FEED(w0)      ((unsigned)(((w0) >> 17) & 0x3ull))
#define WT_CAPTURE_TRUNCATED     (1ull << 19)
#define WT_CAPTURE_FCS_BAD       (1ull << 20)
#define WT_CAPTURE_CATEGORY(w0)  ((unsigned)(((w0) >> 24) & 0x3Full))
#define WT_CAPTURE_STORY(w0)     ((unsigned)(((w0) >> 40) & 0xFFull))
#define WT_CAPTURE_WORD_SEQ      1u
#define WT_CAPTURE_WORD_STORY_ID 2u
#define WT_CAPTURE_WORD_TOD      3u

/* COUNTERS */
enum wt_counter {
  WT_CNT_RX_FRAMES0 = 0,
  WT_CNT_RX_FRAMES1 = 1,
  WT_CNT_DROP_FILTER0 = 2,
  WT_CNT_DROP_FILTER1 = 3,
  WT_CNT_DROP_HEADER0 = 4,
  WT_CNT_DROP_HEADER1 = 5,
  WT_CNT_DROP_RUNT0 = 6,
  WT_CNT_DROP_RUNT1 = 7,
  WT_CNT_FCS_BAD0 = 8,
  WT_CNT_FCS_BAD1 = 9,
  WT_CNT_DUPLICATE = 10,
  WT_CNT_STALE = 11,
  WT_CNT_GAP = 12,
  WT_CNT_REVERT = 13,
  WT_CNT_STORIES = 14,
  WT_CNT_TRUNC = 15,
  WT_CNT_FIRES = 16,
  WT_CNT_ORDERS = 17,
  WT_CNT_ORDERS_LATE = 18,
  WT_CNT_CUT = 19,
  WT_CNT_CAP_STORY = 20,
  WT_CNT_CAP_SECOND = 21,
  WT_CNT_KILLED = 22,
  WT_CNT_QUEUE_FULL = 23,
  WT_CNT_RETRACTED = 24,
  WT_CNT_UNRETRACTABLE = 25,
  WT_CNT_LATE_HIT = 26,
  WT_CNT_NO_CONTEXT = 27,
  WT_CNT_EVENTS_DROPPED = 28,
  WT_CNT_CAPTURE_DROPPED = 29,
  WT_CNT_TRESET = 30,
  WT_CNT_DEFINED = 31
};

/* DMA CHANNELS */
#define WT_CHAN_TABLES     0u   /* H2C0, table-write records */
#define WT_CHAN_EVENTS     0u   /* C2H0, event records */
#define WT_CHAN_CAPTURE    1u   /* C2H1, capture records */
#define WT_REG_DMA         0x1000u
#define WT_REG_DMA_END     0x3000u  /* 0x1000 to 0x2FFF belong to the DMA unit */
#define WT_DMA_H2C(c)      (0x1000u + 0x40u * (c))   /* c = 0..3 */
#define WT_DMA_C2H(c)      (0x1100u + 0x40u * (c))   /* c = 0..3 */
#define WT_DMA_RING_BASE   0x00u
#define WT_DMA_RING_SIZE   0x08u
#define WT_DMA_TAIL        0x10u
#define WT_DMA_HEAD        0x18u
#define WT_DMA_CONTROL     0x20u
#define WT_DMA_STATUS      0x28u
#define WT_DMA_WB_ADDR     0x30u
#define WT_DMA_IRQ         0x38u

#define WT_DMA_RING_SIZE_MASK 0xFull
#define WT_DMA_RING_SIZE_MIN  4u
#define WT_DMA_RING_SIZE_MAX  15u
#define WT_DMA_RING_BASE_ALIGN 64u
#define WT_DMA_WB_ADDR_ALIGN  8u
#define WT_DMA_C2H_REC_LEN_MULT  8u   /* C2H0, C2H1 buffer length multiple; any buffer address */
#define WT_DMA_C2H_FIFO_LEN_MULT 32u  /* C2H2, C2H3 buffer length multiple; any buffer address */
#define WT_DMA_FIFO_BEAT_BYTES   32u  /* H2C1..H2C3, C2H2, C2H3 port beat */
#define WT_DMA_INDEX_MASK     0xFFFFull

#define WT_DMA_CONTROL_RUN    (1ull << 0)
#define WT_DMA_CONTROL_ABORT  (1ull << 1)
#define WT_DMA_CONTROL_IRQ_EN (1ull << 2)
#define WT_DMA_CONTROL_WB_EN  (1ull << 3)
#define WT_DMA_CONTROL_CLEAR  (1ull << 4)

#define WT_DMA_STATUS_STATE_MASK  0x3ull
#define WT_DMA_STATUS_CAUSE_SHIFT 8
#define WT_DMA_STATUS_CAUSE_MASK  0xFull
#define WT_DMA_STATUS_TAGS_SHIFT  16
#define WT_DMA_STATUS_TAGS_MASK   0x3Full

enum wt_dma_state { WT_DMA_IDLE = 0, WT_DMA_RUNNING = 1, WT_DMA_DRAINING = 2, WT_DMA_HALTED = 3 };

enum wt_dma_cause {
  WT_DMA_CAUSE_NONE = 0,
  WT_DMA_CAUSE_ABORT = 1,
  WT_DMA_CAUSE_TIMEOUT = 2,
  WT_DMA_CAUSE_POISONED = 3,
  WT_DMA_CAUSE_UR = 4,
  WT_DMA_CAUSE_CA = 5,
  WT_DMA_CAUSE_MALFORMED = 6,
  WT_DMA_CAUSE_DESCRIPTOR = 7,
  WT_DMA_CAUSE_KEEP = 8 /* C2H2, C2H3 port beat with a bad keep */
};

#define WT_DMA_IRQ_COUNT_MASK 0xFFFFull
#define WT_DMA_IRQ_TIME_SHIFT 16
#define WT_DMA_IRQ_TIME_MASK  0xFFFFull
#define WT_DMA_ERR_IRQ_ENABLE (1ull << 32)

/* DMA global registers */
#define WT_REG_DMA_TIMEOUT     0x1200u
#define WT_REG_DMA_QUARANTINE  0x1208u
#define WT_REG_DMA_TICK        0x1210u
#define WT_REG_DMA_QUOTA       0x1218u
#define WT_REG_DMA_ERR_IRQ     0x1220u
#define WT_REG_DMA_TAGS        0x1228u
#define WT_REG_DMA_CPL_DROPPED 0x1230u
#define WT_REG_DMA_TIMEOUTS    0x1238u
#define WT_REG_DMA_POISONED    0x1240u

/* reset values */
#define WT_DMA_RING_BASE_RESET  0u
#define WT_DMA_RING_SIZE_RESET  4u
#define WT_DMA_TAIL_RESET       0u
#define WT_DMA_HEAD_RESET       0u
#define WT_DMA_CONTROL_RESET    0u
#define WT_DMA_STATUS_RESET     0u
#define WT_DMA_WB_ADDR_RESET    0u
#define WT_DMA_IRQ_RESET        1u     /* count threshold 1, no time threshold */
#define WT_DMA_TIMEOUT_RESET    50u    /* microseconds */
#define WT_DMA_QUARANTINE_RESET 4u     /* timeout periods */
#define WT_DMA_TICK_RESET       250u   /* host cycles per microsecond */
#define WT_DMA_QUOTA_RESET      16u
#define WT_DMA_ERR_IRQ_RESET    1u     /* as IRQ, vector 8 disabled */
#define WT_DMA_TAGS_RESET        0u
#define WT_DMA_CPL_DROPPED_RESET 0u
#define WT_DMA_TIMEOUTS_RESET    0u
#define WT_DMA_POISONED_RESET    0u
#define WT_DMA_TIMEOUT_MASK     0xFFFFull
#define WT_DMA_QUARANTINE_MASK  0xFFull
#define WT_DMA_TICK_MASK        0x3FFull
#define WT_DMA_QUOTA_MASK       0x3Full

#define WT_DMA_TAGS_LIVE_MASK         0x3Full
#define WT_DMA_TAGS_QUARANTINED_SHIFT 8
#define WT_DMA_TAGS_QUARANTINED_MASK  0x3Full

/* Descriptor, 16 bytes */
struct wt_descriptor {
  uint64_t address;
  uint32_t length;
  uint32_t flags;
};

#define WT_DESC_IRQ        (1u << 0)
#define WT_DESC_EOP        (1u << 1)
#define WT_DESC_MAX_LENGTH (1u << 24)

/* C2H write-back of descriptor bytes 8 to 15 */
#define WT_DESC_WB_BYTES_MASK 0xFFFFFFFFull
#define WT_DESC_WB_DONE       (1ull << 32)
#define WT_DESC_WB_EOP        (1ull << 33)
#define WT_DESC_WB_USER       (1ull << 34)

/* Table-write record in host memory, 16 bytes */
struct wt_table_record {
  uint64_t data;
  uint64_t control;   /* addr 15:0, table id 19:16, WT_TWR_VALID */
};

/* MSI-X */
#define WT_REG_MSIX        0x2000u
#define WT_MSIX_VECTORS    9u
#define WT_MSIX_ENTRY(v)   (0x2000u + 16u * (v))
#define WT_MSIX_ADDR_LO    0x0u
#define WT_MSIX_ADDR_HI    0x4u
#define WT_MSIX_DATA       0x8u
#define WT_MSIX_CONTROL    0xCu
#define WT_MSIX_MASKED     (1u << 0)
#define WT_REG_MSIX_PBA    0x2800u
#define WT_MSIX_ADDR_LO_RESET 0u
#define WT_MSIX_ADDR_HI_RESET 0u
#define WT_MSIX_DATA_RESET    0u
#define WT_MSIX_CONTROL_RESET WT_MSIX_MASKED
#define WT_MSIX_PBA_RESET     0u
#define WT_MSIX_VEC_H2C(c) (c)
#define WT_MSIX_VEC_C2H(c) (4u + (c))
#define WT_MSIX_VEC_ERROR  8u   /* GAP, REVERT, TRUNC, QUEUE_FULL, LATE_HIT, NO_CONTEXT, LINE_RESET */
#define WT_MSIX_PBA_MASK   0x1FFull

#endif
