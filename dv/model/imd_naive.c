#include "imd_naive.h"

#include <stdlib.h>
#include <string.h>

typedef struct {
  uint8_t  bytes[64];
  int      len;
  uint32_t rule;
} naive_pattern_t;

struct imd_naive {
  naive_pattern_t *patterns;
  uint32_t         count;
  uint32_t         cap;
  int              sorted;
};

imd_naive_t *imd_naive_new(void)
{
  return (imd_naive_t *)calloc(1, sizeof(imd_naive_t));
}

void imd_naive_free(imd_naive_t *naive)
{
  if (!naive)
    return;
  free(naive->patterns);
  free(naive);
}

int imd_naive_add(imd_naive_t *naive, const uint8_t *bytes, int len, uint32_t rule)
{
  if (len < 1 || len > 64 || rule >= (1u << 20))
    return -1;
  if (naive->count == naive->cap) {
    naive->cap = naive->cap ? 2 * naive->cap : 256;
    naive->patterns = (naive_pattern_t *)realloc(naive->patterns, naive->cap * sizeof(naive_pattern_t));
  }
  naive_pattern_t *p = &naive->patterns[naive->count++];
  memcpy(p->bytes, bytes, (size_t)len);
  p->len = len;
  p->rule = rule;
  naive->sorted = 0;
  return 0;
}

static int by_rule(const void *a, const void *b)
{
  uint32_t x = ((const naive_pattern_t *)a)->rule;
  uint32_t y = ((const naive_pattern_t *)b)->rule;
  return (x > y) - (x < y);
}

uint32_t imd_naive_scan(const imd_naive_t *naive, const uint8_t *text, int len,
                        int own_lo, int own_hi,
                        uint32_t *rules, uint32_t *ends, uint32_t max)
{
  // rule order inside one end offset
  if (!naive->sorted) {
    imd_naive_t *writable = (imd_naive_t *)naive;
    qsort(writable->patterns, writable->count, sizeof(naive_pattern_t), by_rule);
    writable->sorted = 1;
  }

  if (own_lo < 0)
    own_lo = 0;
  if (own_hi > len)
    own_hi = len;

  uint32_t found = 0;
  for (int end = own_lo; end < own_hi; end++) {
    for (uint32_t i = 0; i < naive->count; i++) {
      const naive_pattern_t *p = &naive->patterns[i];
      int start = end + 1 - p->len;
      if (start < 0 || text[end] != p->bytes[p->len - 1] ||
          memcmp(text + start, p->bytes, (size_t)p->len) != 0)
        continue;
      if (found < max) {
        rules[found] = p->rule;
        ends[found] = (uint32_t)end;
      }
      found++;
    }
  }
  return found;
}
