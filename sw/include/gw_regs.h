/* Glasswort-SWE registers, descriptors and completion records */
#ifndef GW_REGS_H
#define GW_REGS_H

#include <stdint.h>

/* Register offsets */
#define GW_REG_ID             0x000u
#define GW_REG_CTRL           0x004u
#define GW_REG_STATUS         0x008u
#define GW_REG_DRING_BASE_LO  0x010u
#define GW_REG_DRING_BASE_HI  0x014u
#define GW_REG_DRING_SIZE     0x018u
#define GW_REG_DRING_HEAD     0x01Cu
#define GW_REG_DRING_TAIL     0x020u
#define GW_REG_CRING_BASE_LO  0x030u
#define GW_REG_CRING_BASE_HI  0x034u
#define GW_REG_CRING_SIZE     0x038u
#define GW_REG_CRING_HEAD     0x03Cu
#define GW_REG_CRING_TAIL     0x040u
#define GW_REG_IRQ_STATUS     0x050u
#define GW_REG_IRQ_ENABLE     0x054u
#define GW_REG_ERR_LOG        0x060u
#define GW_REG_ERR_ADDR_LO    0x064u
#define GW_REG_ERR_ADDR_HI    0x068u
#define GW_REG_CNT_BATCHES    0x070u
#define GW_REG_CNT_ERRORS     0x074u
#define GW_REG_CNT_BLOCKS     0x078u
#define GW_REG_CNT_BEATS      0x07Cu

/* ID */
#define GW_ID_MAGIC_SHIFT     16
#define GW_ID_MAGIC_MASK      0xFFFF0000u
#define GW_ID_MAGIC           0x6757u
#define GW_ID_VERSION_SHIFT   8
#define GW_ID_VERSION_MASK    0x0000FF00u
#define GW_ID_VERSION         0x12u
#define GW_ID_INSTANCE_SHIFT  0
#define GW_ID_INSTANCE_MASK   0x00000007u
/* Hashes and paths the build has */
#define GW_ID_SHA256          (1u << 3)
#define GW_ID_KECCAK          (1u << 4)
#define GW_ID_RIPEMD          (1u << 5)
#define GW_ID_LOGUP           (1u << 6)

/* CTRL */
#define GW_CTRL_ENABLE        (1u << 0)
#define GW_CTRL_ABORT         (1u << 1)
#define GW_CTRL_RESTART       (1u << 2)

/* STATUS */
#define GW_STATUS_BUSY        (1u << 0)
#define GW_STATUS_HALTED      (1u << 1)
#define GW_STATUS_CLEARING    (1u << 2)

/* Ring registers, both rings */
#define GW_RING_BASE_LO_MASK  0xFFFFFFE0u
#define GW_RING_BASE_HI_MASK  0x0000FFFFu
#define GW_RING_SIZE_MASK     0x0000001Fu
#define GW_RING_LOG2_MIN      1u
#define GW_RING_LOG2_MAX      16u
#define GW_RING_PTR_MASK      0x0001FFFFu
#define GW_RING_ENTRY_BYTES   32u

/* Ring pointers of a ring of 2^log2 entries: index bits and a wrap bit */
static inline uint32_t gw_ring_ptr_mask(unsigned log2)
{
  return (2u << log2) - 1u;
}

static inline uint32_t gw_ring_index(uint32_t ptr, unsigned log2)
{
  return ptr & ((1u << log2) - 1u);
}

static inline uint32_t gw_ring_wrap(uint32_t ptr, unsigned log2)
{
  return (ptr >> log2) & 1u;
}

static inline uint32_t gw_ring_advance(uint32_t ptr, uint32_t count, unsigned log2)
{
  return (ptr + count) & gw_ring_ptr_mask(log2);
}

static inline uint32_t gw_ring_used(uint32_t head, uint32_t tail, unsigned log2)
{
  return (tail - head) & gw_ring_ptr_mask(log2);
}

static inline int gw_ring_full(uint32_t head, uint32_t tail, unsigned log2)
{
  return gw_ring_used(head, tail, log2) == (1u << log2);
}

/* IRQ_STATUS and IRQ_ENABLE */
#define GW_IRQ_DONE           (1u << 0)
#define GW_IRQ_ERROR          (1u << 1)
#define GW_IRQ_HALT           (1u << 2)
#define GW_IRQ_ALL            0x00000007u

/* ERR_LOG and ERR_ADDR_HI */
#define GW_ERR_LOG_STATUS_SHIFT  0
#define GW_ERR_LOG_STATUS_MASK   0x000000FFu
#define GW_ERR_LOG_REASON_SHIFT  8
#define GW_ERR_LOG_REASON_MASK   0x0000FF00u
#define GW_ERR_LOG_VALID         (1u << 16)
#define GW_ERR_ADDR_HI_MASK      0x0000FFFFu

/* Completion status codes */
#define GW_CODE_OK              0x00u
#define GW_CODE_READ_ERR        0x01u
#define GW_CODE_WRITE_ERR       0x02u
#define GW_CODE_MALFORMED       0x03u
#define GW_CODE_OVERFLOW        0x04u
#define GW_CODE_ABORTED         0x05u
/* Only ever seen in ERR_LOG, never in a record */
#define GW_CODE_CPL_WRITE_ERR   0x06u

/* Malformed reasons */
#define GW_MAL_NONE           0x00u
#define GW_MAL_TYPE           0x01u
#define GW_MAL_RESERVED       0x02u
#define GW_MAL_ALIGN          0x03u
#define GW_MAL_LENGTH         0x04u
#define GW_MAL_HEIGHT         0x05u
#define GW_MAL_COUNT          0x06u
#define GW_MAL_FIELD_ENC      0x07u
#define GW_MAL_CHAIN_REGION   0x08u
#define GW_MAL_STRIDE         0x09u
/* Never reported since RIPEMD-160 took hash code 3 */
#define GW_MAL_HASH_CODE      0x0Au
#define GW_MAL_HASH_BUILD     0x0Bu
#define GW_MAL_KECCAK_CONT    0x0Cu
#define GW_MAL_LOGUP_BUILD    0x0Du
#define GW_MAL_LOGUP_FIELD    0x0Eu
#define GW_MAL_LOGUP_LAYOUT   0x0Fu
#define GW_MAL_CHAL_PLACE     0x10u
#define GW_MAL_CHAL_RANGE     0x11u
#define GW_MAL_CHAL_BASE      0x12u

/* Trace geometry and limits */
#define GW_ROW_GROUPS         49u
#define GW_ROW_CELLS          392u
#define GW_BLOCK_ROWS         65u
#define GW_KECCAK_BLOCK_ROWS  170u
#define GW_RIPEMD_BLOCK_ROWS  41u
#define GW_KECCAK_RATE_BYTES  136u
#define GW_LKP_ENTRIES        824u
#define GW_HEIGHT_MIN         64u
#define GW_HEIGHT_MAX         (1u << 22)
#define GW_MSG_BYTES_MAX      (UINT64_C(1) << 32)
#define GW_CONT_BLOCKS_MAX    (1u << 26)
#define GW_RESULT_SLOT_BYTES  32u

/* Blocks of a message of len bytes, after SHA-256 or RIPEMD-160 padding */
static inline uint64_t gw_msg_blocks(uint64_t len)
{
  return (len + 72u) / 64u;
}

/* Blocks of a message of len bytes, after Keccak-256 or SHA3-256 padding */
static inline uint64_t gw_keccak_msg_blocks(uint64_t len)
{
  return len / GW_KECCAK_RATE_BYTES + 1u;
}

/* Descriptors: eight 32-bit words, stored little-endian */
#define GW_DESC_BYTES         32u
#define GW_DESC_WORDS         8u
#define GW_DESC_TYPE_SHIFT    0
#define GW_DESC_TYPE_MASK     0x0000000Fu
#define GW_DESC_BATCH_START   0x1u
#define GW_DESC_MESSAGE       0x2u
#define GW_DESC_CONTINUATION  0x3u
#define GW_DESC_BATCH_END     0x4u
#define GW_DESC_CHALLENGE     0x5u

/* Batch-start */
#define GW_BS_LAYOUT_SHIFT    4
#define GW_BS_LAYOUT_MASK     0x00000010u
#define GW_BS_FIELD_SHIFT     5
#define GW_BS_FIELD_MASK      0x00000060u
#define GW_BS_ENC_SHIFT       7
#define GW_BS_ENC_MASK        0x00000080u
#define GW_BS_HASH_SHIFT      8
#define GW_BS_HASH_MASK       0x00000300u
#define GW_BS_LOGUP           (1u << 10)
#define GW_BS_COUNT_SHIFT     16
#define GW_BS_COUNT_MASK      0xFFFF0000u
#define GW_BS_HEIGHT_MASK     0x007FFFFFu
#define GW_BS_ADDR_HI_MASK    0x0000FFFFu
#define GW_BS_RESULT_HI_SHIFT 16
#define GW_BS_TAG_SHIFT       16
#define GW_BS_TAG_MASK        0xFFFF0000u

#define GW_LAYOUT_ROW_MAJOR   0u
#define GW_LAYOUT_COL_MAJOR   1u
#define GW_FIELD_BABYBEAR     0u
#define GW_FIELD_KOALABEAR    1u
#define GW_FIELD_GOLDILOCKS   2u
#define GW_ENC_CANONICAL      0u
#define GW_ENC_MONTGOMERY     1u
#define GW_HASH_SHA256        0u
#define GW_HASH_KECCAK256     1u
#define GW_HASH_SHA3_256      2u
#define GW_HASH_RIPEMD160     3u

struct gw_batch_start {
  uint32_t layout;
  uint32_t field;
  uint32_t encoding;
  uint32_t hash;
  uint32_t logup;
  uint32_t count;
  uint32_t height;
  uint32_t col_stride;
  uint64_t trace_base;
  uint64_t result_base;
  uint64_t mult_base;
  uint32_t tag;
};

static inline void gw_pack_batch_start(uint32_t w[GW_DESC_WORDS], const struct gw_batch_start *b)
{
  w[0] = GW_DESC_BATCH_START |
         ((b->layout << GW_BS_LAYOUT_SHIFT) & GW_BS_LAYOUT_MASK) |
         ((b->field << GW_BS_FIELD_SHIFT) & GW_BS_FIELD_MASK) |
         ((b->encoding << GW_BS_ENC_SHIFT) & GW_BS_ENC_MASK) |
         ((b->hash << GW_BS_HASH_SHIFT) & GW_BS_HASH_MASK) |
         (b->logup ? GW_BS_LOGUP : 0u) |
         ((b->count << GW_BS_COUNT_SHIFT) & GW_BS_COUNT_MASK);
  w[1] = b->height & GW_BS_HEIGHT_MASK;
  w[2] = b->col_stride;
  w[3] = ((uint32_t)(b->trace_base >> 32) & GW_BS_ADDR_HI_MASK) |
         (((uint32_t)(b->result_base >> 32) & GW_BS_ADDR_HI_MASK) << GW_BS_RESULT_HI_SHIFT);
  w[4] = (uint32_t)b->trace_base;
  w[5] = (uint32_t)b->result_base;
  w[6] = (uint32_t)b->mult_base;
  w[7] = ((uint32_t)(b->mult_base >> 32) & GW_BS_ADDR_HI_MASK) |
         ((b->tag << GW_BS_TAG_SHIFT) & GW_BS_TAG_MASK);
}

/* Message: length in w2 and w3[0], address in w4 and w5[15:0] */
#define GW_MSG_LEN_HI_MASK    0x00000001u
#define GW_MSG_ADDR_HI_MASK   0x0000FFFFu

static inline void gw_pack_message(uint32_t w[GW_DESC_WORDS], uint64_t addr, uint64_t len)
{
  w[0] = GW_DESC_MESSAGE;
  w[1] = 0u;
  w[2] = (uint32_t)len;
  w[3] = (uint32_t)(len >> 32) & GW_MSG_LEN_HI_MASK;
  w[4] = (uint32_t)addr;
  w[5] = (uint32_t)(addr >> 32) & GW_MSG_ADDR_HI_MASK;
  w[6] = 0u;
  w[7] = 0u;
}

/* Continuation: blocks in w2, data at w4/w5, chaining state at w6/w7 */
#define GW_CONT_ADDR_HI_MASK  0x0000FFFFu

static inline void gw_pack_continuation(uint32_t w[GW_DESC_WORDS], uint64_t addr, uint32_t blocks,
                                        uint64_t chain_addr)
{
  w[0] = GW_DESC_CONTINUATION;
  w[1] = 0u;
  w[2] = blocks;
  w[3] = 0u;
  w[4] = (uint32_t)addr;
  w[5] = (uint32_t)(addr >> 32) & GW_CONT_ADDR_HI_MASK;
  w[6] = (uint32_t)chain_addr;
  w[7] = (uint32_t)(chain_addr >> 32) & GW_CONT_ADDR_HI_MASK;
}

/* Batch-end */
#define GW_BE_IRQ             (1u << 4)

static inline void gw_pack_batch_end(uint32_t w[GW_DESC_WORDS], int irq)
{
  unsigned i;

  w[0] = GW_DESC_BATCH_END | (irq ? GW_BE_IRQ : 0u);
  for (i = 1u; i < GW_DESC_WORDS; i++) {
    w[i] = 0u;
  }
}

/* Challenge: alpha0 to alpha3 in w1 to w4, each below p whatever the
   batch's encoding. It sits right behind the batch-start of a logUp batch,
   so that batch's entries start at offset 2. */
#define GW_BABYBEAR_P         0x78000001u
#define GW_EXT_DEGREE         4u

static inline void gw_pack_challenge(uint32_t w[GW_DESC_WORDS],
                                     const uint32_t alpha[GW_EXT_DEGREE])
{
  unsigned i;

  w[0] = GW_DESC_CHALLENGE;
  for (i = 0u; i < GW_EXT_DEGREE; i++) {
    w[1u + i] = alpha[i];
  }
  for (i = 1u + GW_EXT_DEGREE; i < GW_DESC_WORDS; i++) {
    w[i] = 0u;
  }
}

/* Completion record: eight 32-bit words, little-endian */
#define GW_CPL_BYTES          32u
#define GW_CPL_WORDS          8u
#define GW_CPL_STATUS_MASK    0x000000FFu
#define GW_CPL_INSTANCE_SHIFT 8
#define GW_CPL_INSTANCE_MASK  0x00000700u
#define GW_CPL_TAG_SHIFT      16
#define GW_CPL_TAG_MASK       0xFFFF0000u
#define GW_CPL_START_MASK     0x0000FFFFu
#define GW_CPL_ROWS_MASK      0x007FFFFFu
#define GW_CPL_OFFSET_MASK    0x0000FFFFu
#define GW_CPL_REASON_SHIFT   16
#define GW_CPL_REASON_MASK    0x00FF0000u
#define GW_CPL_RESP_SHIFT     24
#define GW_CPL_RESP_MASK      0x03000000u
#define GW_CPL_ADDR_HI_MASK   0x0000FFFFu
#define GW_CPL_PHASE          (1u << 0)

struct gw_completion {
  uint32_t status;
  uint32_t instance;
  uint32_t tag;
  uint32_t start_index;
  uint32_t real_rows;
  uint32_t entries;
  uint32_t offset;
  uint32_t reason;
  uint32_t resp;
  uint64_t err_addr;
  uint32_t phase;
};

static inline void gw_unpack_completion(struct gw_completion *c, const uint32_t w[GW_CPL_WORDS])
{
  c->status = w[0] & GW_CPL_STATUS_MASK;
  c->instance = (w[0] & GW_CPL_INSTANCE_MASK) >> GW_CPL_INSTANCE_SHIFT;
  c->tag = (w[0] & GW_CPL_TAG_MASK) >> GW_CPL_TAG_SHIFT;
  c->start_index = w[1] & GW_CPL_START_MASK;
  c->real_rows = w[2] & GW_CPL_ROWS_MASK;
  c->entries = w[3];
  c->offset = w[4] & GW_CPL_OFFSET_MASK;
  c->reason = (w[4] & GW_CPL_REASON_MASK) >> GW_CPL_REASON_SHIFT;
  c->resp = (w[4] & GW_CPL_RESP_MASK) >> GW_CPL_RESP_SHIFT;
  c->err_addr = (uint64_t)w[5] | ((uint64_t)(w[6] & GW_CPL_ADDR_HI_MASK) << 32);
  c->phase = w[7] & GW_CPL_PHASE;
}

#endif /* GW_REGS_H */
