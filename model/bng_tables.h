// ============================================================================
// bng_tables.h : constant tables of the NR polar chain
// ============================================================================

#ifndef BNG_TABLES_H
#define BNG_TABLES_H

#include <stdint.h>

#define BNG_N_MAX    512
#define BNG_K_IL_MAX 164
#define BNG_A_MIN    12
#define BNG_A_MAX    140
#define BNG_CRC_LEN  24
#define BNG_E_MAX    2048
#define BNG_XM_MAX   187

// Positions below 512, least reliable first
extern const uint16_t bng_reliability[BNG_N_MAX];

extern const uint8_t bng_subblock_pattern[32];
extern const uint8_t bng_il_pattern[BNG_K_IL_MAX];

// x^m mod g(x) for m = 0 .. 187, and the remainder of the 24 ones per A
extern const uint32_t bng_crc_xm[BNG_XM_MAX + 1];
extern const uint32_t bng_crc_seed[BNG_A_MAX + 1];

#endif
