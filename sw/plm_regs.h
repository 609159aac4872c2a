/* Pollucite-LPM register map of plm_v4 and plm_ds */
#ifndef PLM_REGS_H
#define PLM_REGS_H

#include <stdint.h>

/* Identification */
#define PLM_ID                      0x000u
#define PLM_ID_VALUE                0x504C4D34u
#define PLM_DS_ID_VALUE             0x504C4D44u
#define PLM_VERSION                 0x004u
#define PLM_VERSION_VALUE           0x00010000u
#define PLM_VERSION_MAJOR_SHIFT     16u
#define PLM_VERSION_MAJOR_MASK      0xFFFF0000u
#define PLM_VERSION_MINOR_SHIFT     0u
#define PLM_VERSION_MINOR_MASK      0x0000FFFFu

/* Status */
#define PLM_STATUS                  0x008u
#define PLM_STATUS_INIT_BUSY        (1u << 0)
#define PLM_STATUS_CMD_FULL         (1u << 1)
#define PLM_STATUS_CMD_EMPTY        (1u << 2)
#define PLM_STATUS_CMD_LEVEL_SHIFT  8u
#define PLM_STATUS_CMD_LEVEL_MASK   0x00001F00u
#define PLM_STATUS_CPL_LEVEL_SHIFT  16u
#define PLM_STATUS_CPL_LEVEL_MASK   0x001F0000u

/* Sticky errors, write 1 to clear */
#define PLM_ERROR                   0x00Cu
#define PLM_ERROR_PUSH_FULL         (1u << 0)
#define PLM_ERROR_STATUS_SEEN(s)    (1u << (s))
#define PLM_ERROR_STATUS_SEEN_MASK  0x0000007Eu

/* Interrupt */
#define PLM_IRQ_STATUS              0x010u
#define PLM_IRQ_ENABLE              0x014u
#define PLM_IRQ_CPL_AVAIL           (1u << 0)
#define PLM_IRQ_PUSH_ERROR          (1u << 1)
#define PLM_IRQ_SWEEP_DONE          (1u << 2)
#define PLM_IRQ_ALL                 0x00000007u

/* Command staging */
#define PLM_CMD_PREFIX(i)           (0x020u + 4u * (uint32_t)(i))
#define PLM_CMD_PREFIX0             0x020u
#define PLM_CMD_PREFIX1             0x024u
#define PLM_CMD_PREFIX2             0x028u
#define PLM_CMD_PREFIX3             0x02Cu
#define PLM_CMD_LEN                 0x030u
#define PLM_CMD_LEN_MASK            0x000000FFu
#define PLM_CMD_FAMILY              0x034u
#define PLM_CMD_FAMILY_MASK         0x00000001u
#define PLM_CMD_NH                  0x038u
#define PLM_CMD_NH_MASK             0x000FFFFFu
#define PLM_CMD_OPCODE              0x03Cu
#define PLM_CMD_OPCODE_MASK         0x00000007u
#define PLM_CMD_TAG                 0x040u
#define PLM_CMD_TAG_MASK            0x0000FFFFu
#define PLM_CMD_PUSH                0x044u

/* Completion pop, a read removes the entry */
#define PLM_CPL_POP                 0x048u
#define PLM_CPL_VALID               (1u << 31)
#define PLM_CPL_STATUS_SHIFT        16u
#define PLM_CPL_STATUS_MASK         0x00070000u
#define PLM_CPL_TAG_SHIFT           0u
#define PLM_CPL_TAG_MASK            0x0000FFFFu

/* Saturating counts of failed commands, one per status code 1 to 6 */
#define PLM_ERR_COUNT(s)            (0x060u + 4u * ((uint32_t)(s) - 1u))
#define PLM_ERR_EXISTS              0x060u
#define PLM_ERR_NOT_FOUND           0x064u
#define PLM_ERR_NO_SPACE            0x068u
#define PLM_ERR_BANK_FULL           0x06Cu
#define PLM_ERR_LINK_FULL           0x070u
#define PLM_ERR_BAD_CMD             0x074u

/* Occupancy */
#define PLM_POOL_PL1                0u
#define PLM_POOL_PL2                1u
#define PLM_POOL_RESULT             2u
#define PLM_POOL_MASK               0x001FFFFFu
#define PLM_HIGH_WATER(p)           (0x080u + 4u * (uint32_t)(p))
#define PLM_WORDS_USED(p)           (0x090u + 4u * (uint32_t)(p))
#define PLM_BANKS                   8u
#define PLM_BANK_FIRST_LEN          25u
#define PLM_BANK_ENTRIES(b)         (0x0A0u + 4u * (uint32_t)(b))
#define PLM_BANK_ENTRIES_MASK       0x0001FFFFu
#define PLM_STASH_USED(b)           (0x0C0u + 4u * (uint32_t)(b))
#define PLM_STASH_USED_MASK         0x0000001Fu

/* plm_ds occupancy, every pool and bank at its own offset */
#define PLM_POOL_PL3                3u
#define PLM_POOL_PL4                4u
#define PLM_POOL_QL1                5u
#define PLM_POOL_QL2                6u
#define PLM_POOL_QL3                7u
#define PLM_POOL_QL4                8u
#define PLM_DS_POOLS                9u
#define PLM_DS_HIGH_WATER(p)        (0x100u + 4u * (uint32_t)(p))
#define PLM_DS_WORDS_USED(p)        (0x140u + 4u * (uint32_t)(p))
#define PLM_DS_BANK_V6(b)           (8u + (uint32_t)(b))
#define PLM_DS_BANK_V6_FIRST_LEN    49u
#define PLM_DS_BANK_ROOT            24u
#define PLM_DS_BANK_LINK(j)         (25u + (uint32_t)(j))
#define PLM_DS_BANKS                29u
#define PLM_DS_BANK_ENTRIES(b)      (0x200u + 4u * (uint32_t)(b))
#define PLM_DS_STASH_USED(b)        (0x280u + 4u * (uint32_t)(b))

/* Opcodes */
#define PLM_OP_INSERT               1u
#define PLM_OP_DELETE               2u
#define PLM_OP_MODIFY               3u

/* Families */
#define PLM_FAMILY_V4               0u
#define PLM_FAMILY_V6               1u

/* Completion status codes */
#define PLM_ST_OK                   0u
#define PLM_ST_EXISTS               1u
#define PLM_ST_NOT_FOUND            2u
#define PLM_ST_NO_SPACE             3u
#define PLM_ST_BANK_FULL            4u
#define PLM_ST_LINK_FULL            5u
#define PLM_ST_BAD_CMD              6u

/* FIFO depths */
#define PLM_CMD_FIFO_DEPTH          16u
#define PLM_CPL_FIFO_DEPTH          16u

#endif /* PLM_REGS_H */
