#include "ila_regs.h"

/* offsets and constants against the register map */
_Static_assert(ILA_PROFILE_CTRL(0) == 0x100u, "PROFILE_CTRL of profile 0");
_Static_assert(ILA_PROFILE_BUDGET(3) == 0x164u, "PROFILE_BUDGET of profile 3");
_Static_assert(ILA_PROFILE_RANGE(1) == 0x128u, "PROFILE_RANGE of profile 1");
_Static_assert(ILA_PROFILE_KEY_SEL(2, 3) == 0x15Cu, "PROFILE_KEY_SEL3 of profile 2");
_Static_assert(ILA_CONFIG_VALUE ==
                   ((8u << ILA_CONFIG_BANKS_SHIFT) | (1024u << ILA_CONFIG_BANK_ENTRIES_SHIFT) |
                    (16u << ILA_CONFIG_RANGE_WIDTH_SHIFT) |
                    (16u << ILA_CONFIG_WRITE_SPACING_SHIFT)),
               "CONFIG fields");
_Static_assert(ILA_WORST0_VALUE == ((30u << ILA_WORST_PREFIX_SHIFT) | (28u << ILA_WORST_SRGE_SHIFT) |
                                    (15u << ILA_WORST_DIRPE2_SHIFT) |
                                    (7u << ILA_WORST_DIRPE4_SHIFT)),
               "WORST0 fields");
_Static_assert(ILA_WORST1_VALUE == ((28u << ILA_WORST_CGFE1_SHIFT) | (15u << ILA_WORST_CGFE2_SHIFT) |
                                    (7u << ILA_WORST_CGFE4_SHIFT)),
               "WORST1 fields");

/* field layouts */
_Static_assert(ILA_RANGE_MODE_MASK(2) == 0x0000000Eu << 20, "range field 2 mode");
_Static_assert(ILA_RANGE_SOURCE_MASK(1) == 0x1F0u << 10, "range field 1 source");
_Static_assert(ILA_KEY_SEL_REG(19) == 3u && ILA_KEY_SEL_SHIFT(19) == 24u, "key word 19");
_Static_assert(ILA_SEL_ENCODED(2, 3) == 43u, "last encoded select");
_Static_assert((ILA_CTRL_FIRST_BANK_MASK >> ILA_CTRL_FIRST_BANK_SHIFT) == 7u, "first bank");
_Static_assert((ILA_STATUS_OCCUPIED_MASK >> ILA_STATUS_OCCUPIED_SHIFT) == 0x3FFFu, "occupied");
_Static_assert(ILA_CMD_RANGE_HI_SHIFT(2) + ILA_CMD_RANGE_BITS == ILA_CMD_BEAT_BITS, "header");
_Static_assert(ILA_CPL_STRINGS_SHIFT(2) + ILA_CPL_STRINGS_BITS == 88u, "completion");
