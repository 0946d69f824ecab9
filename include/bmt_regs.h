/* Bometa-DSP host registers */

#ifndef BMT_REGS_H
#define BMT_REGS_H

/* Register offsets */
#define BMT_REG_ID          0x0000u
#define BMT_REG_CTRL        0x0008u
#define BMT_REG_STATUS      0x0010u
#define BMT_REG_PC          0x0018u
#define BMT_REG_FAULT       0x0020u
#define BMT_REG_BP0         0x0028u
#define BMT_REG_BP1         0x0030u
#define BMT_REG_IRQ_ENABLE  0x0038u
#define BMT_REG_IRQ_STATUS  0x0040u
#define BMT_REG_DB_H2C      0x0048u
#define BMT_REG_DB_C2H      0x0050u
#define BMT_REG_WPTR        0x0058u
#define BMT_REG_RPTR        0x0060u
#define BMT_REG_DBG_SEL     0x0068u
#define BMT_REG_DBG_DATA    0x0070u

/* Data aperture */
#define BMT_DATA_BASE       0x1000u
#define BMT_DATA_SIZE       0x1000u
#define BMT_DATA_LAST       0x1FFFu

/* ID */
#define BMT_ID_MAGIC                0x424D5444ull
#define BMT_ID_MAGIC_MASK           0x00000000FFFFFFFFull
#define BMT_ID_LOOKASIDE            (1ull << 32)
#define BMT_ID_DMEM_LOG2_SHIFT      40
#define BMT_ID_DMEM_LOG2_MASK       (0xFFull << BMT_ID_DMEM_LOG2_SHIFT)

/* CTRL, write one to act */
#define BMT_CTRL_RUN                (1ull << 0)
#define BMT_CTRL_HALT               (1ull << 1)
#define BMT_CTRL_STEP               (1ull << 2)
#define BMT_CTRL_CORE_RESET         (1ull << 3)

/* STATUS */
#define BMT_STATUS_HALTED           (1ull << 0)
#define BMT_STATUS_BUSY             (1ull << 1)
#define BMT_STATUS_FAULTED          (1ull << 2)
#define BMT_STATUS_BP_HIT           (1ull << 3)
#define BMT_STATUS_CORE_RESET       (1ull << 4)
#define BMT_STATUS_WBUF_EMPTY       (1ull << 5)
#define BMT_STATUS_BP_INDEX_SHIFT   6
#define BMT_STATUS_BP_INDEX_MASK    (0x3ull << BMT_STATUS_BP_INDEX_SHIFT)

/* PC */
#define BMT_PC_SHIFT                0
#define BMT_PC_MASK                 0xFFFull

/* FAULT */
#define BMT_FAULT_PC_SHIFT          0
#define BMT_FAULT_PC_MASK           (0xFFFull << BMT_FAULT_PC_SHIFT)
#define BMT_FAULT_CAUSE_SHIFT       16
#define BMT_FAULT_CAUSE_MASK        (0xFull << BMT_FAULT_CAUSE_SHIFT)
#define BMT_FAULT_SLOT_SHIFT        24
#define BMT_FAULT_SLOT_MASK         (0x3ull << BMT_FAULT_SLOT_SHIFT)
#define BMT_FAULT_VALID             (1ull << 31)

/* Fault causes */
#define BMT_FAULT_CAUSE_NONE        0u
#define BMT_FAULT_CAUSE_ILLEGAL     1u
#define BMT_FAULT_CAUSE_CONFLICT    2u
#define BMT_FAULT_CAUSE_RANGE       3u
#define BMT_FAULT_CAUSE_MISALIGNED  4u
#define BMT_FAULT_CAUSE_LOOP        5u
#define BMT_FAULT_CAUSE_STACK       6u
#define BMT_FAULT_CAUSE_COMMAND     7u

/* BP0 and BP1 */
#define BMT_BP_PC_SHIFT             0
#define BMT_BP_PC_MASK              (0xFFFull << BMT_BP_PC_SHIFT)
#define BMT_BP_ENABLE               (1ull << 16)

/* IRQ_ENABLE and IRQ_STATUS */
#define BMT_IRQ_DOORBELL            (1ull << 0)
#define BMT_IRQ_FAULT               (1ull << 1)
#define BMT_IRQ_BREAKPOINT          (1ull << 2)
#define BMT_IRQ_HALT                (1ull << 3)
#define BMT_IRQ_DMA_ERROR           (1ull << 4)
#define BMT_IRQ_JOB_DONE            (1ull << 5)
#define BMT_IRQ_ALL                 0x3Full

/* DB_H2C and DB_C2H */
#define BMT_DB_MASK                 0xFFFFFFFFull

/* WPTR and RPTR */
#define BMT_PTR_ADDR_SHIFT          0
#define BMT_PTR_ADDR_MASK           0xFFFFFFF8ull
#define BMT_PTR_IMEM                (1ull << 32)

/* DBG_SEL */
#define BMT_DBG_SEL_CLASS_SHIFT     0
#define BMT_DBG_SEL_CLASS_MASK      (0x7ull << BMT_DBG_SEL_CLASS_SHIFT)
#define BMT_DBG_SEL_INDEX_SHIFT     8
#define BMT_DBG_SEL_INDEX_MASK      (0x1Full << BMT_DBG_SEL_INDEX_SHIFT)
#define BMT_DBG_SEL_WORD_SHIFT      16
#define BMT_DBG_SEL_WORD_MASK       (0x7ull << BMT_DBG_SEL_WORD_SHIFT)

/* Debug classes */
#define BMT_DBG_CLASS_SCALAR        0u
#define BMT_DBG_CLASS_VECTOR        1u
#define BMT_DBG_CLASS_MASKREG       2u
#define BMT_DBG_CLASS_EXEC          3u
#define BMT_DBG_CLASS_LOOP          4u
#define BMT_DBG_CLASS_PC            5u
#define BMT_DBG_CLASS_STACK         6u

/* Loop class fields of DBG_DATA */
#define BMT_DBG_LOOP_START_SHIFT    0
#define BMT_DBG_LOOP_START_MASK     (0xFFFull << BMT_DBG_LOOP_START_SHIFT)
#define BMT_DBG_LOOP_END_SHIFT      16
#define BMT_DBG_LOOP_END_MASK       (0xFFFull << BMT_DBG_LOOP_END_SHIFT)
#define BMT_DBG_LOOP_COUNT_SHIFT    32
#define BMT_DBG_LOOP_COUNT_MASK     (0xFFFFFFFFull << BMT_DBG_LOOP_COUNT_SHIFT)
#define BMT_DBG_LOOP_INNER          0u
#define BMT_DBG_LOOP_OUTER          1u
#define BMT_DBG_LOOP_ACTIVE         2u

/* Divergence stack class fields of DBG_DATA: index 0 is the top entry */
#define BMT_DBG_STACK_RECONV_SHIFT  0
#define BMT_DBG_STACK_RECONV_MASK   (0xFFFull << BMT_DBG_STACK_RECONV_SHIFT)
#define BMT_DBG_STACK_SECOND        (1ull << 15)
#define BMT_DBG_STACK_START_SHIFT   16
#define BMT_DBG_STACK_START_MASK    (0xFFFull << BMT_DBG_STACK_START_SHIFT)
#define BMT_DBG_STACK_RESTORE_SHIFT 32
#define BMT_DBG_STACK_RESTORE_MASK  (0xFFFFull << BMT_DBG_STACK_RESTORE_SHIFT)
#define BMT_DBG_STACK_PATH_SHIFT    48
#define BMT_DBG_STACK_PATH_MASK     (0xFFFFull << BMT_DBG_STACK_PATH_SHIFT)
#define BMT_DBG_STACK_DEPTH_INDEX   8u

/* Instruction memory seen through the aperture */
#define BMT_IMEM_BYTES              0x10000u
#define BMT_IMEM_BUNDLE_BYTES       16u

/* Job DMA registers, lookaside build */
#define BMT_REG_JQ_BASE             0x0080u
#define BMT_REG_JQ_SIZE             0x0088u
#define BMT_REG_JQ_PROD             0x0090u
#define BMT_REG_JQ_CONS             0x0098u
#define BMT_REG_CQ_BASE             0x00A0u
#define BMT_REG_CQ_SIZE             0x00A8u
#define BMT_REG_CQ_HEAD             0x00B0u
#define BMT_REG_CQ_TAIL             0x00B8u
#define BMT_REG_JOB_CTRL            0x00C0u
#define BMT_REG_JOB_STATUS          0x00C8u

/* Ring base, size and indices */
#define BMT_RING_BASE_MASK          0xFFFFFFFFFFFFFFC0ull
#define BMT_RING_SIZE_MASK          0xFull
#define BMT_RING_INDEX_MASK         0xFFFFull
#define BMT_RING_MAX_LOG2           15u

/* JOB_CTRL */
#define BMT_JOB_CTRL_ENABLE         (1ull << 0)

/* JOB_STATUS, sticky bits cleared by writing one */
#define BMT_JOB_STATUS_DESC_ERROR   (1ull << 0)
#define BMT_JOB_STATUS_MALFORMED    (1ull << 1)
#define BMT_JOB_STATUS_READ_ERROR   (1ull << 2)
#define BMT_JOB_STATUS_WRITE_ERROR  (1ull << 3)
#define BMT_JOB_STATUS_CQ_FULL      (1ull << 4)
#define BMT_JOB_STATUS_CQ_WR_ERROR  (1ull << 5)
#define BMT_JOB_STATUS_STRAY        (1ull << 6)
#define BMT_JOB_STATUS_STICKY       0x7Full
#define BMT_JOB_STATUS_BUSY         (1ull << 16)

/* Job descriptor, 64 bytes */
#define BMT_JOB_DESC_BYTES          64u
#define BMT_JOB_DESC_PKT_ADDR       0u
#define BMT_JOB_DESC_RES_ADDR       8u
#define BMT_JOB_DESC_LENGTHS        16u
#define BMT_JOB_DESC_META           24u
#define BMT_JOB_PKT_LEN_SHIFT       0
#define BMT_JOB_PKT_LEN_MASK        (0x3FFFull << BMT_JOB_PKT_LEN_SHIFT)
#define BMT_JOB_RES_SIZE_SHIFT      16
#define BMT_JOB_RES_SIZE_MASK       (0x3FFFull << BMT_JOB_RES_SIZE_SHIFT)
#define BMT_JOB_PKT_MAX             9216u
#define BMT_JOB_ADDR_ALIGN          64u
#define BMT_JOB_META_MASK           0xFFFFFFFFFFFF0000ull

/* Job tag in frame metadata: slot in 13:8, generation in 15:14 */
#define BMT_JOB_SLOT_SHIFT          8
#define BMT_JOB_SLOT_MASK           (0x3Full << BMT_JOB_SLOT_SHIFT)
#define BMT_JOB_GEN_SHIFT           14
#define BMT_JOB_GEN_MASK            (0x3ull << BMT_JOB_GEN_SHIFT)
#define BMT_JOB_TAG_MASK            (0xFFull << BMT_JOB_SLOT_SHIFT)
#define BMT_JOB_SLOTS               64u

/* Completion entry, 16 bytes: word 0 the result metadata, word 1 below */
#define BMT_JOB_CPL_BYTES           16u
#define BMT_JOB_CPL_INDEX_SHIFT     0
#define BMT_JOB_CPL_INDEX_MASK      (0xFFFFull << BMT_JOB_CPL_INDEX_SHIFT)
#define BMT_JOB_CPL_LEN_SHIFT       16
#define BMT_JOB_CPL_LEN_MASK        (0xFFFFull << BMT_JOB_CPL_LEN_SHIFT)
#define BMT_JOB_CPL_STATUS_SHIFT    32
#define BMT_JOB_CPL_STATUS_MASK     (0xFFull << BMT_JOB_CPL_STATUS_SHIFT)
#define BMT_JOB_CPL_PHASE           (1ull << 63)

/* Completion status bits */
#define BMT_JOB_CPL_DESC_ERROR      (1u << 0)
#define BMT_JOB_CPL_MALFORMED       (1u << 1)
#define BMT_JOB_CPL_READ_ERROR      (1u << 2)
#define BMT_JOB_CPL_WRITE_ERROR     (1u << 3)
#define BMT_JOB_CPL_OVERFLOW        (1u << 4)
#define BMT_JOB_CPL_FLAGGED         (1u << 5)
#define BMT_JOB_CPL_NO_RESULT       (1u << 6)

/* Memory master IDs of the job DMA */
#define BMT_JOB_ID_RESULT           40u
#define BMT_JOB_ID_COMPLETION       41u
#define BMT_JOB_ID_DESCRIPTOR       42u
#define BMT_JOB_ID_PACKET           43u

/* Core reset length in cycles */
#define BMT_CORE_RESET_CYCLES       16u

#endif
