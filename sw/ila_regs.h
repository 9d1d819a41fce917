#ifndef ILA_REGS_H
#define ILA_REGS_H

/* register offsets */
#define ILA_REG_ID               0x000u
#define ILA_REG_CONFIG           0x004u
#define ILA_REG_STATUS           0x008u
#define ILA_REG_ERROR            0x00Cu
#define ILA_REG_WORST0           0x010u
#define ILA_REG_WORST1           0x014u
#define ILA_REG_LOOKUPS          0x020u
#define ILA_REG_HITS             0x024u
#define ILA_REG_CMD_OK           0x028u
#define ILA_REG_CMD_REFUSED      0x02Cu
#define ILA_REG_MOVES            0x030u

#define ILA_NUM_PROFILES         4u
#define ILA_PROFILE_BASE         0x100u
#define ILA_PROFILE_STRIDE       0x020u
#define ILA_PROFILE_CTRL(p)      (ILA_PROFILE_BASE + ILA_PROFILE_STRIDE * (p) + 0x00u)
#define ILA_PROFILE_BUDGET(p)    (ILA_PROFILE_BASE + ILA_PROFILE_STRIDE * (p) + 0x04u)
#define ILA_PROFILE_RANGE(p)     (ILA_PROFILE_BASE + ILA_PROFILE_STRIDE * (p) + 0x08u)
#define ILA_PROFILE_KEY_SEL(p, r) \
  (ILA_PROFILE_BASE + ILA_PROFILE_STRIDE * (p) + 0x10u + 4u * (r))

/* reset and constant values */
#define ILA_ID_VALUE             0x494C4131u
#define ILA_CONFIG_VALUE         0x21040008u
#define ILA_WORST0_VALUE         0x070F1C1Eu
#define ILA_WORST1_VALUE         0x00070F1Cu
#define ILA_BUDGET_RESET         900u
#define ILA_KEY_SEL_RESET        0x3FFFFFFFu

/* CONFIG */
#define ILA_CONFIG_BANKS_SHIFT          0u
#define ILA_CONFIG_BANKS_MASK           0x000000FFu
#define ILA_CONFIG_BANK_ENTRIES_SHIFT   8u
#define ILA_CONFIG_BANK_ENTRIES_MASK    0x000FFF00u
#define ILA_CONFIG_RANGE_WIDTH_SHIFT    20u
#define ILA_CONFIG_RANGE_WIDTH_MASK     0x01F00000u
#define ILA_CONFIG_WRITE_SPACING_SHIFT  25u
#define ILA_CONFIG_WRITE_SPACING_MASK   0xFE000000u

/* STATUS */
#define ILA_STATUS_BUSY_SHIFT           0u
#define ILA_STATUS_BUSY_MASK            0x0000000Fu
#define ILA_STATUS_BUSY(p)              (1u << (p))
#define ILA_STATUS_PENDING              (1u << 4)
#define ILA_STATUS_OCCUPIED_SHIFT       16u
#define ILA_STATUS_OCCUPIED_MASK        0x3FFF0000u

/* ERROR, write one to clear */
#define ILA_ERROR_PROFILE               (1u << 0)
#define ILA_ERROR_ADDRESS               (1u << 1)

/* WORST0 and WORST1, one byte per mode */
#define ILA_WORST_PREFIX_SHIFT          0u
#define ILA_WORST_SRGE_SHIFT            8u
#define ILA_WORST_DIRPE2_SHIFT          16u
#define ILA_WORST_DIRPE4_SHIFT          24u
#define ILA_WORST_CGFE1_SHIFT           0u
#define ILA_WORST_CGFE2_SHIFT           8u
#define ILA_WORST_CGFE4_SHIFT           16u
#define ILA_WORST_MASK                  0xFFu

/* PROFILE_CTRL */
#define ILA_CTRL_ENABLE                 (1u << 0)
#define ILA_CTRL_FIRST_BANK_SHIFT       4u
#define ILA_CTRL_FIRST_BANK_MASK        0x00000070u
#define ILA_CTRL_LAST_BANK_SHIFT        8u
#define ILA_CTRL_LAST_BANK_MASK         0x00000700u

/* PROFILE_BUDGET */
#define ILA_BUDGET_SHIFT                0u
#define ILA_BUDGET_MASK                 0x0000FFFFu

/* PROFILE_RANGE, one 10-bit group per range field */
#define ILA_NUM_RANGES                  3u
#define ILA_RANGE_FIELD_SHIFT(f)        (10u * (f))
#define ILA_RANGE_ENABLE(f)             (1u << ILA_RANGE_FIELD_SHIFT(f))
#define ILA_RANGE_MODE_SHIFT(f)         (ILA_RANGE_FIELD_SHIFT(f) + 1u)
#define ILA_RANGE_MODE_MASK(f)          (0x7u << ILA_RANGE_MODE_SHIFT(f))
#define ILA_RANGE_SOURCE_SHIFT(f)       (ILA_RANGE_FIELD_SHIFT(f) + 4u)
#define ILA_RANGE_SOURCE_MASK(f)        (0x1Fu << ILA_RANGE_SOURCE_SHIFT(f))

/* PROFILE_KEY_SEL0 to 3, five 6-bit selects per register */
#define ILA_KEY_WORDS                   20u
#define ILA_SELS_PER_REG                5u
#define ILA_KEY_SEL_REG(word)           ((word) / ILA_SELS_PER_REG)
#define ILA_KEY_SEL_SHIFT(word)         (6u * ((word) % ILA_SELS_PER_REG))
#define ILA_KEY_SEL_MASK(word)          (0x3Fu << ILA_KEY_SEL_SHIFT(word))
#define ILA_SEL_FIELD_WORD(n)           (n)
#define ILA_SEL_ENCODED(f, k)           (32u + 4u * (f) + (k))
#define ILA_SEL_ZERO                    63u

/* range modes */
#define ILA_MODE_PREFIX                 0u
#define ILA_MODE_SRGE                   1u
#define ILA_MODE_DIRPE2                 2u
#define ILA_MODE_DIRPE4                 3u
#define ILA_MODE_CGFE1                  4u
#define ILA_MODE_CGFE2                  5u
#define ILA_MODE_CGFE4                  6u

/* command opcodes */
#define ILA_OP_INSERT                   1u
#define ILA_OP_DELETE                   2u

/* completion status */
#define ILA_ST_OK                       0u
#define ILA_ST_FORMAT                   1u
#define ILA_ST_PROFILE                  2u
#define ILA_ST_RULE                     3u
#define ILA_ST_EXISTS                   4u
#define ILA_ST_NOT_FOUND                5u
#define ILA_ST_RANGE                    6u
#define ILA_ST_BUDGET                   7u
#define ILA_ST_FULL                     8u

/* command header, bit positions in the 128-bit beat */
#define ILA_CMD_BEAT_BITS               128u
#define ILA_CMD_INSERT_BEATS            7u
#define ILA_CMD_DELETE_BEATS            1u
#define ILA_CMD_OPCODE_SHIFT            0u
#define ILA_CMD_OPCODE_BITS             4u
#define ILA_CMD_PROFILE_SHIFT           4u
#define ILA_CMD_PROFILE_BITS            2u
#define ILA_CMD_RULE_SHIFT              8u
#define ILA_CMD_RULE_BITS               13u
#define ILA_CMD_RANGE_LO_SHIFT(f)       (32u + 32u * (f))
#define ILA_CMD_RANGE_HI_SHIFT(f)       (48u + 32u * (f))
#define ILA_CMD_RANGE_BITS              16u

/* insert payload beats */
#define ILA_CMD_ACTION_BEAT             1u
#define ILA_CMD_ACTION_SHIFT            0u
#define ILA_CMD_ACTION_BITS             64u
#define ILA_CMD_PATTERN_BEAT(i)         (2u + (i))
#define ILA_CMD_PATTERN_BEATS           5u
#define ILA_CMD_WORDS_PER_BEAT          4u
#define ILA_CMD_VALUE_SHIFT             0u
#define ILA_CMD_CARE_SHIFT              64u

/* completion beat, bit positions in the 128-bit beat */
#define ILA_CPL_OPCODE_SHIFT            0u
#define ILA_CPL_OPCODE_BITS             4u
#define ILA_CPL_STATUS_SHIFT            4u
#define ILA_CPL_STATUS_BITS             4u
#define ILA_CPL_PROFILE_SHIFT           8u
#define ILA_CPL_PROFILE_BITS            2u
#define ILA_CPL_RULE_SHIFT              16u
#define ILA_CPL_RULE_BITS               13u
#define ILA_CPL_ENTRIES_SHIFT           32u
#define ILA_CPL_ENTRIES_BITS            16u
#define ILA_CPL_MOVES_SHIFT             48u
#define ILA_CPL_MOVES_BITS              16u
#define ILA_CPL_STRINGS_SHIFT(f)        (64u + 8u * (f))
#define ILA_CPL_STRINGS_BITS            8u

#endif
