#ifndef IMD_IMAGE_H
#define IMD_IMAGE_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

// IMAGE CONSTANTS
#define IMD_LINE_BYTES    64
#define IMD_MAX_LINES     8192u        // 13-bit line index
#define IMD_ROOT_LINE     1u
#define IMD_MAX_DEPTH     64
#define IMD_INLINE_IDS    8
#define IMD_IDS_PER_LINE  8
#define IMD_MAX_LIST      256          // list lines read per output
#define IMD_MAGIC         0x494D4431u  // "IMD1"
#define IMD_VERSION       1u

enum imd_kind {
  IMD_KIND_INVALID = 0,
  IMD_KIND_BITMAP  = 1,
  IMD_KIND_PATH    = 2,
  IMD_KIND_LIST    = 3,
  IMD_KIND_HEADER  = 4
};

// RESULT CODES
enum imd_result {
  IMD_OK = 0,
  IMD_ERR_ARG,          // bad length, rule ID over 20 bits, call out of order
  IMD_ERR_TOO_BIG,      // more lines than a 13-bit index reaches
  IMD_ERR_LIST,         // a pattern needs more than 64 list lines, or an output more than 256
  IMD_ERR_NO_SITE       // corruption asked for a structure the image does not have
};

// CORRUPTIONS
enum imd_corrupt {
  IMD_BAD_FAIL_DEEPER = 1,  // failure pointer to a node that is not shallower
  IMD_BAD_FAIL_LOOP,        // two failure pointers pointing at each other
  IMD_BAD_SUFFIX_LOOP,      // last list line of a pattern links to itself
  IMD_BAD_CONT,             // continuation count that does not fall
  IMD_BAD_KIND,             // node line with an unknown type
  IMD_BAD_RANGE             // child base outside the image
};

typedef struct {
  uint32_t line;   // relative line of the state's node
  uint32_t depth;
} imd_state_t;

typedef struct {
  uint32_t rule;
  uint32_t end;    // index of the match's last byte in the scanned stream
} imd_match_t;

typedef struct imd_image imd_image_t;

// BUILDER
// Patterns are added, then imd_image_build lays out the lines. A pattern is
// 1 to 64 bytes with a 20-bit rule ID. The same bytes may be added again
// under another ID. The image is header line 0, the root bitmap node at
// line 1, every other node in breadth-first order with the children of a
// node on consecutive lines in byte order, then the match-list lines.
// A node holds up to 8 of its own IDs inline. Its list pointer leads to the
// rest of its own IDs, or else to the first list line of its dictionary
// suffix. A pattern that is the dictionary suffix of some state keeps every
// one of its IDs in list lines, inline ones included.
imd_image_t *imd_image_new(void);
void         imd_image_free(imd_image_t *image);
int          imd_image_add(imd_image_t *image, const uint8_t *bytes, int len, uint32_t rule);
int          imd_image_build(imd_image_t *image);

// Image length in lines, header included. After IMD_ERR_TOO_BIG it still
// gives the length the image would need.
uint32_t     imd_image_lines(const imd_image_t *image);
uint32_t     imd_image_patterns(const imd_image_t *image);
uint32_t     imd_image_nodes(const imd_image_t *image);

// 64 bytes of line index, byte k holding bits 8k+7 to 8k of the line.
// Null when the line is outside the built image.
const uint8_t *imd_image_line(const imd_image_t *image, uint32_t line);

// AC state after bytes, starting at the state whose node sits on
// start_line. Taken from the builder's trie, not from the lines.
int imd_image_state(const imd_image_t *image, uint32_t start_line,
                    const uint8_t *bytes, int len, imd_state_t *state);

// Bytes spelling the state whose node sits on line, or -1.
int imd_image_path(const imd_image_t *image, uint32_t line, uint8_t *bytes);

// Damage a built image. The trigger returned is a byte string that, scanned
// from the root, reaches the damaged structure.
int imd_image_corrupt(imd_image_t *image, int kind, uint32_t seed,
                      uint8_t *trigger, int *trigger_len);

// REFERENCE WALK
// Steps through the image lines the way a lane context does: root read,
// start-state read, goto and failure reads with their depth checks, output
// walks for owned end offsets. Outputs are collected for stream indices in
// [own_lo, own_hi). A region of limit lines bounds every read.
typedef struct {
  int         malformed;
  uint32_t    reads;
  imd_state_t final_state;
  uint32_t    n_matches;
  uint32_t    deepest;         // deepest state reached
  uint32_t    deep_misses;     // bytes that miss at depth 63 or 64
  uint32_t    failure_reads;
} imd_walk_t;

int imd_image_walk(const imd_image_t *image, uint32_t limit, imd_state_t start,
                   const uint8_t *bytes, int len, int own_lo, int own_hi,
                   imd_match_t *matches, uint32_t max_matches, imd_walk_t *result);

const char *imd_result_text(int code);

#ifdef __cplusplus
}
#endif

#endif
