/* Uppsala-DTE register and load map, full size */

#ifndef UD_REGS_H
#define UD_REGS_H

/* Sizes */
#define UD_TENANTS 8u
#define UD_BANKS 8u
#define UD_TYPES 16u
#define UD_FIELDS 32u
#define UD_CLASSES 8u
#define UD_WHEEL_SLOTS 32u
#define UD_BANK_ROWS 32u
#define UD_ROW_LANES 32u
#define UD_TREE_SLOTS 16u
#define UD_SUB_BANKS 2u
#define UD_LEAF_WORDS 512u
#define UD_DESC_SLOTS 2u

/* Global registers */
#define UD_ID 0x0000u
#define UD_ID_VALUE 0x55445445u
#define UD_VERSION 0x0004u
#define UD_VERSION_VALUE 0x00010000u
#define UD_IRQ_STATUS 0x0010u
#define UD_IRQ_MASK 0x0014u
#define UD_FRAMES 0x0020u
#define UD_BAD_FRAMES 0x0024u
#define UD_MALFORMED 0x0028u
#define UD_MESSAGES 0x002Cu
#define UD_TRUNCATED 0x0030u

/* Reservation wheels */
#define UD_WHEEL(b, i) (0x0400u + 4u * (32u * (unsigned)(b) + (unsigned)(i)))
#define UD_WHEEL_TENANT_SHIFT 0u
#define UD_WHEEL_TENANT_MASK 0x7u
#define UD_WHEEL_VALID_SHIFT 3u
#define UD_WHEEL_VALID_MASK 0x1u

/* Field table */
#define UD_FIELD(y, f) (0x1000u + 4u * (32u * (unsigned)(y) + (unsigned)(f)))
#define UD_FIELD_OFFSET_SHIFT 0u
#define UD_FIELD_OFFSET_MASK 0xFFu
#define UD_FIELD_WIDTH_M1_SHIFT 8u
#define UD_FIELD_WIDTH_M1_MASK 0x3u
#define UD_FIELD_SIGNED_SHIFT 10u
#define UD_FIELD_SIGNED_MASK 0x1u
#define UD_FIELD_BIG_ENDIAN_SHIFT 11u
#define UD_FIELD_BIG_ENDIAN_MASK 0x1u
#define UD_FIELD_VALID_SHIFT 12u
#define UD_FIELD_VALID_MASK 0x1u

/* Tenant blocks */
#define UD_TENANT(t) (0x2000u + 0x400u * (unsigned)(t))

#define UD_CTRL(t) (UD_TENANT(t) + 0x000u)
#define UD_CTRL_ENABLE_SHIFT 0u
#define UD_CTRL_ENABLE_MASK 0x1u

#define UD_STATUS(t) (UD_TENANT(t) + 0x004u)
#define UD_STATUS_MODEL_VALID_SHIFT 0u
#define UD_STATUS_MODEL_VALID_MASK 0x1u
#define UD_STATUS_ACTIVE_SLOT_SHIFT 1u
#define UD_STATUS_ACTIVE_SLOT_MASK 0x1u
#define UD_STATUS_PENDING_SHIFT 2u
#define UD_STATUS_PENDING_MASK 0x1u
#define UD_STATUS_SLOT0_DRAINED_SHIFT 3u
#define UD_STATUS_SLOT0_DRAINED_MASK 0x1u
#define UD_STATUS_SLOT1_DRAINED_SHIFT 4u
#define UD_STATUS_SLOT1_DRAINED_MASK 0x1u
#define UD_STATUS_RESULT_SHIFT 8u
#define UD_STATUS_RESULT_MASK 0x7u

#define UD_COMMIT(t) (UD_TENANT(t) + 0x008u)
#define UD_COMMIT_REQUEST_SHIFT 0u
#define UD_COMMIT_REQUEST_MASK 0x1u

#define UD_ROW_RANGE(t) (UD_TENANT(t) + 0x010u)
#define UD_ROW_RANGE_LO_SHIFT 0u
#define UD_ROW_RANGE_LO_MASK 0x1Fu
#define UD_ROW_RANGE_HI_SHIFT 8u
#define UD_ROW_RANGE_HI_MASK 0x1Fu

#define UD_SLOT_RANGE(t) (UD_TENANT(t) + 0x014u)
#define UD_SLOT_RANGE_LO_SHIFT 0u
#define UD_SLOT_RANGE_LO_MASK 0xFu
#define UD_SLOT_RANGE_HI_SHIFT 8u
#define UD_SLOT_RANGE_HI_MASK 0xFu

#define UD_LEAF_RANGE(t) (UD_TENANT(t) + 0x018u)
#define UD_LEAF_RANGE_LO_SHIFT 0u
#define UD_LEAF_RANGE_LO_MASK 0x1FFu
#define UD_LEAF_RANGE_HI_SHIFT 16u
#define UD_LEAF_RANGE_HI_MASK 0x1FFu

#define UD_WEIGHT(t) (UD_TENANT(t) + 0x020u)
#define UD_WEIGHT_SHIFT 0u
#define UD_WEIGHT_MASK 0xFFu

#define UD_OUT_WEIGHT(t) (UD_TENANT(t) + 0x024u)
#define UD_OUT_WEIGHT_SHIFT 0u
#define UD_OUT_WEIGHT_MASK 0xFFu

#define UD_BUCKET_RATE(t) (UD_TENANT(t) + 0x028u)
#define UD_BUCKET_RATE_SHIFT 0u
#define UD_BUCKET_RATE_MASK 0xFFFFu

#define UD_BUCKET_DEPTH(t) (UD_TENANT(t) + 0x02Cu)
#define UD_BUCKET_DEPTH_SHIFT 0u
#define UD_BUCKET_DEPTH_MASK 0xFFFFu

#define UD_FAULT(t) (UD_TENANT(t) + 0x040u)
#define UD_FAULT_CAUSE_SHIFT 0u
#define UD_FAULT_CAUSE_MASK 0x7u
#define UD_FAULT_LATCHED_SHIFT 31u
#define UD_FAULT_LATCHED_MASK 0x1u

#define UD_FAULT_ADDR(t) (UD_TENANT(t) + 0x044u)

/* Fault causes */
#define UD_FAULT_CAUSE_ROW 1u
#define UD_FAULT_CAUSE_SLOT 2u
#define UD_FAULT_CAUSE_LEAF 3u
#define UD_FAULT_CAUSE_FEATURE 4u

/* Commit results in STATUS */
#define UD_COMMIT_ACCEPTED 0u
#define UD_COMMIT_BAD_ROWS 1u
#define UD_COMMIT_BAD_SLOTS 2u
#define UD_COMMIT_BAD_FEATURE 4u
#define UD_COMMIT_OVERLAP 5u
#define UD_COMMIT_IN_FLIGHT 6u

/* Tenant counters */
#define UD_SUBSCRIBED(t) (UD_TENANT(t) + 0x080u)
#define UD_DECISIONS(t) (UD_TENANT(t) + 0x084u)
#define UD_CANCELS(t) (UD_TENANT(t) + 0x088u)
#define UD_DROP_OVERFLOW(t) (UD_TENANT(t) + 0x08Cu)
#define UD_DROP_TRUNCATED(t) (UD_TENANT(t) + 0x090u)
#define UD_DROP_FAULT(t) (UD_TENANT(t) + 0x094u)
#define UD_DROP_VOID(t) (UD_TENANT(t) + 0x098u)
#define UD_ROWS(t) (UD_TENANT(t) + 0x09Cu)
#define UD_COMPARES(t) (UD_TENANT(t) + 0x0A0u)

/* Descriptor slots */
#define UD_DESC(t, s) (UD_TENANT(t) + 0x100u + 0x80u * (unsigned)(s))

#define UD_DESC_TYPE_MASK(t, s) (UD_DESC(t, s) + 0x00u)
#define UD_DESC_TYPE_MASK_SHIFT 0u
#define UD_DESC_TYPE_MASK_MASK 0xFFFFu

#define UD_DESC_NOUT(t, s) (UD_DESC(t, s) + 0x04u)
#define UD_DESC_NOUT_SHIFT 0u
#define UD_DESC_NOUT_MASK 0xFu

#define UD_DESC_FEATURE_MASK(t, s) (UD_DESC(t, s) + 0x08u)
#define UD_DESC_FEATURE_MASK_SHIFT 0u
#define UD_DESC_FEATURE_MASK_MASK 0xFFFFFFFFu

#define UD_DESC_FIRE_CLASSES(t, s) (UD_DESC(t, s) + 0x0Cu)
#define UD_DESC_FIRE_CLASSES_SHIFT 0u
#define UD_DESC_FIRE_CLASSES_MASK 0xFFu

#define UD_DESC_FIRE_MIN_SCORE(t, s) (UD_DESC(t, s) + 0x10u)
#define UD_DESC_FIRE_MIN_SCORE_SHIFT 0u
#define UD_DESC_FIRE_MIN_SCORE_MASK 0xFFFFFFu

#define UD_DESC_FIRE_MIN_MARGIN(t, s) (UD_DESC(t, s) + 0x14u)
#define UD_DESC_FIRE_MIN_MARGIN_SHIFT 0u
#define UD_DESC_FIRE_MIN_MARGIN_MASK 0xFFFFu

#define UD_DESC_ROWS(t, s, b) (UD_DESC(t, s) + 0x20u + 4u * (unsigned)(b))
#define UD_DESC_ROWS_FIRST_SHIFT 0u
#define UD_DESC_ROWS_FIRST_MASK 0x1Fu
#define UD_DESC_ROWS_COUNT_SHIFT 8u
#define UD_DESC_ROWS_COUNT_MASK 0x3Fu

#define UD_DESC_TREES(t, s, b) (UD_DESC(t, s) + 0x40u + 4u * (unsigned)(b))
#define UD_DESC_TREES_SHIFT 0u
#define UD_DESC_TREES_MASK 0xFFFFu

#define UD_DESC_BASE(t, s, c) (UD_DESC(t, s) + 0x60u + 4u * (unsigned)(c))
#define UD_DESC_BASE_SHIFT 0u
#define UD_DESC_BASE_MASK 0xFFFFFFu

/* Load port addresses */
#define UD_LOAD_STAGE(l) (0x00000u + 8u * (unsigned)(l))
#define UD_LOAD_ROW(b, r) (0x08000u + 8u * (32u * (unsigned)(b) + (unsigned)(r)))
#define UD_LOAD_TREE(b, s) (0x10000u + 8u * (16u * (unsigned)(b) + (unsigned)(s)))
#define UD_LOAD_LEAF(b, h, w) \
  (0x20000u + 8u * (512u * (2u * (unsigned)(b) + (unsigned)(h)) + (unsigned)(w)))

/* Node word */
#define UD_NODE_THRESHOLD_SHIFT 0u
#define UD_NODE_THRESHOLD_MASK 0xFFFFFFFFull
#define UD_NODE_FEATURE_SHIFT 32u
#define UD_NODE_FEATURE_MASK 0x1Full
#define UD_NODE_POS_SHIFT 40u
#define UD_NODE_POS_MASK 0x3Full
#define UD_NODE_TREE_SEL_SHIFT 48u
#define UD_NODE_TREE_SEL_MASK 0x3ull
#define UD_NODE_VALID_SHIFT 63u
#define UD_NODE_VALID_MASK 0x1ull

/* Row header */
#define UD_HDR_TREES 4u
#define UD_HDR_SLOT_SHIFT(k) (5u * (unsigned)(k))
#define UD_HDR_SLOT_MASK 0xFull
#define UD_HDR_VALID_SHIFT(k) (5u * (unsigned)(k) + 4u)
#define UD_HDR_VALID_MASK 0x1ull

/* Tree entry */
#define UD_TREE_LEAF_BASE_SHIFT 0u
#define UD_TREE_LEAF_BASE_MASK 0x1FFull
#define UD_TREE_CLS_SHIFT 16u
#define UD_TREE_CLS_MASK 0x7ull
#define UD_TREE_DEPTH_SHIFT 24u
#define UD_TREE_DEPTH_MASK 0x7ull

/* Leaf word */
#define UD_LEAF_VALUE_SHIFT 0u
#define UD_LEAF_VALUE_MASK 0xFFFFull

#endif
