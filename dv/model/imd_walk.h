#ifndef IMD_WALK_H
#define IMD_WALK_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

// LINE LAYOUT, bit offset and width in the 512-bit line
#define IMD_F_KIND       0, 4
#define IMD_F_DEPTH      4, 7
#define IMD_F_IDS_LSB    64
#define IMD_N_OUT        11, 1
#define IMD_N_NINLINE    12, 4
#define IMD_N_CHILD      16, 13
#define IMD_N_FAIL       32, 13
#define IMD_N_LIST       48, 13
#define IMD_N_LISTVLD    63, 1
#define IMD_N_BITMAP_LSB 256
#define IMD_P_N          11, 6
#define IMD_P_LEAF       17, 1
#define IMD_P_FDEPTH1    18, 1
#define IMD_P_NEXT       19, 13
#define IMD_P_LEAD       32, 8
#define IMD_P_OUT_LSB    40
#define IMD_P_SLOT_LSB   84
#define IMD_P_BYTES_LSB  176
#define IMD_SLOT_BITS    29
#define IMD_S_TAG        0, 3     // slot fields, from the slot's first bit
#define IMD_S_STATE      3, 6
#define IMD_S_VALUE      9, 20
#define IMD_S_LINE       9, 13
#define IMD_L_NIDS       12, 4
#define IMD_L_NEXT       16, 13
#define IMD_L_NEXTVLD    31, 1
#define IMD_L_CONT       32, 6
#define IMD_H_MAGIC      8, 32
#define IMD_H_VERSION    40, 8
#define IMD_H_NLINES     56, 16
#define IMD_H_NPATTERNS  88, 32

#define IMD_LINE_BYTES   64
#define IMD_MAX_LINES    8192u  // 13-bit line index
#define IMD_ROOT_LINE    1u
#define IMD_MAX_DEPTH    64
#define IMD_INLINE_IDS   8
#define IMD_IDS_PER_LINE 8
#define IMD_MAX_LIST     256    // list lines read per output
#define IMD_PATH_STATES  42
#define IMD_PATH_SLOTS   3
#define IMD_MAGIC        0x494D4431u  // "IMD1"
#define IMD_VERSION      2u

enum imd_kind {
  IMD_KIND_INVALID = 0,
  IMD_KIND_BITMAP = 1,
  IMD_KIND_PATH = 2,
  IMD_KIND_LIST = 3,
  IMD_KIND_HEADER = 4
};

enum imd_tag {
  IMD_TAG_EMPTY = 0,
  IMD_TAG_FAIL = 1,
  IMD_TAG_LIST = 2,
  IMD_TAG_IDS1 = 3,     // runs of one to three rule IDs
  IMD_TAG_IDS2 = 4,
  IMD_TAG_IDS3 = 5
};

uint64_t imd_get_field(const uint8_t *line, unsigned lsb, unsigned width);
void     imd_put_field(uint8_t *line, unsigned lsb, unsigned width, uint64_t value);

// An automaton state: the node line, the position in a path node (0 on a
// bitmap node) and the depth
typedef struct {
  uint32_t line;
  uint32_t pos;
  uint32_t depth;
} imd_state_t;

// Lines of rule memory and the region a tenant reads. A line inside the
// region but past the end of mem reads as zero.
typedef struct {
  const uint8_t *mem;
  uint32_t       mem_lines;
  uint32_t       base;
  uint32_t       limit;
} imd_region_t;

typedef void (*imd_emit_fn)(void *arg, uint32_t rule, uint32_t end);

typedef struct {
  int         malformed;
  uint32_t    reads;           // node and list lines read, root included
  imd_state_t final_state;
  uint32_t    n_matches;
  uint32_t    deepest;         // deepest state reached
  uint32_t    deep_misses;     // bytes that miss at depth 63 or 64
  uint32_t    failure_reads;   // failure targets read
  uint32_t    path_bytes;      // bytes consumed inside path nodes
  uint32_t    byte_reads_max;  // most reads one byte cost, its output included
} imd_walk_t;

// Walk bytes[0, len) from start the way a lane context does, with the
// node-read count of the piece. Outputs at indices in [own_lo, own_hi) go to
// emit, in order. A malformed image stops the walk with result->malformed.
void imd_walk(const imd_region_t *region, imd_state_t start, const uint8_t *bytes, int len,
              int own_lo, int own_hi, imd_emit_fn emit, void *arg, imd_walk_t *result);

#ifdef __cplusplus
}
#endif

#endif
