#ifndef IMD_NAIVE_H
#define IMD_NAIVE_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

// Every pattern compared at every end offset of a stream. It keeps its own
// copy of the patterns and shares no code with the image builder, so it can
// check both the builder's automaton and the design.
typedef struct imd_naive imd_naive_t;

imd_naive_t *imd_naive_new(void);
void         imd_naive_free(imd_naive_t *naive);

// 1 to 64 bytes, 20-bit rule ID. Returns 0, or -1 for a bad argument.
int          imd_naive_add(imd_naive_t *naive, const uint8_t *bytes, int len, uint32_t rule);

// Matches whose last byte has a stream index in [own_lo, own_hi), sorted by
// end index and then rule. The return value is the full count, and at most
// max entries are written to rules and ends.
uint32_t     imd_naive_scan(const imd_naive_t *naive, const uint8_t *text, int len,
                            int own_lo, int own_hi,
                            uint32_t *rules, uint32_t *ends, uint32_t max);

#ifdef __cplusplus
}
#endif

#endif
