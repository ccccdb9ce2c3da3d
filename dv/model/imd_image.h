#ifndef IMD_IMAGE_H
#define IMD_IMAGE_H

#include <stdint.h>

#include "imd_walk.h"

#ifdef __cplusplus
extern "C" {
#endif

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
  IMD_BAD_RANGE,            // child base outside the image
  IMD_BAD_PATH_LOOP,        // failure slots of two path nodes pointing at each other
  IMD_BAD_PATH_TAG,         // slot of an undefined tag
  IMD_BAD_PATH_COUNT,       // path node of 0 or more than 42 states
  IMD_BAD_PATH_RUN,         // run of inline IDs past the last slot
  IMD_BAD_PATH_NEXT,        // next of a path node outside the image
  IMD_BAD_SLOT_DEEPER,      // failure slot to a node that is not shallower
  IMD_BAD_SLOT_RANGE,       // failure slot to line 8191, outside any shorter region
  IMD_BAD_SLOT_KIND,        // failure slot to the header line
  IMD_BAD_LIST_IDS          // list lines of a pattern holding more than eight IDs
};

typedef struct {
  uint32_t rule;
  uint32_t end;    // index of the match's last byte in the scanned stream
} imd_match_t;

typedef struct imd_image imd_image_t;

// BUILDER
// Patterns are added, then imd_image_build lays out the lines. A pattern is
// 1 to 64 bytes with a 20-bit rule ID. The same bytes may be added again
// under another ID, and an ID used before is refused. The image is header
// line 0, the root bitmap node at line 1, every other node line in order of
// depth with the children of a bitmap node on consecutive lines in byte
// order, then the match-list lines.
// Runs of single-child states go into path nodes. A chain ends before a
// state that is some failure target, after 42 states, or where it would
// need a fourth slot. A pattern end without children after a chain is held
// as the chain's leaf when its slots fit, with its IDs inline when there
// are at most three of them.
// A bitmap node holds up to 8 of its own IDs inline. Its list pointer leads
// to the rest of its own IDs, or else to the first list line of its
// dictionary suffix. A pattern inside a chain, or that is the dictionary
// suffix of some state, keeps every one of its IDs in list lines.
imd_image_t *imd_image_new(void);
void         imd_image_free(imd_image_t *image);
int          imd_image_add(imd_image_t *image, const uint8_t *bytes, int len, uint32_t rule);
int          imd_image_build(imd_image_t *image);

// Path nodes are built unless turned off before the build
#define IMD_PATHS_DEFAULT 1
int          imd_image_set_paths(imd_image_t *image, int on);

// Image length in lines, header included. After IMD_ERR_TOO_BIG it still
// gives the length the image would need.
uint32_t     imd_image_lines(const imd_image_t *image);
uint32_t     imd_image_patterns(const imd_image_t *image);
uint32_t     imd_image_nodes(const imd_image_t *image);

// Layouts that are counted but never loaded: no leaves held in path
// nodes, or no implicit outputs
int          imd_image_set_layout(imd_image_t *image, int leaves, int implicit);

// With inline IDs turned off, every pattern keeps all of its IDs in list
// lines and no node or leaf holds any. The image reports the same matches,
// and every output that includes a pattern's own IDs reads one more line.
int          imd_image_set_inline(imd_image_t *image, int on);

enum imd_count {
  IMD_COUNT_BITMAP = 0,
  IMD_COUNT_PATH,
  IMD_COUNT_LIST,
  IMD_COUNT_LEAVES,      // leaves held in path nodes
  IMD_COUNT_TWO_CHAINS,  // lower bound of a layout of two chains per line
  IMD_COUNT_FAIL_SLOTS,  // slots and links read from the path lines
  IMD_COUNT_ID_RUNS,
  IMD_COUNT_IMPLICIT,    // implicit outputs
  IMD_COUNT_FDEPTH1,     // path lines with fdepth1 set
  IMD_COUNT_INLINE       // own IDs held inline in node lines
};

uint32_t     imd_image_count(const imd_image_t *image, int what);

// 64 bytes of line index, byte k holding bits 8k+7 to 8k of the line.
// Null when the line is outside the built image.
const uint8_t *imd_image_line(const imd_image_t *image, uint32_t line);

// AC state after bytes from start, taken from the builder's trie, not from
// the lines
int imd_image_state(const imd_image_t *image, imd_state_t start, const uint8_t *bytes, int len,
                    imd_state_t *state);

// Damage a built image. The trigger returned is a byte string that, scanned
// from the root, reaches the damaged structure.
int imd_image_corrupt(imd_image_t *image, int kind, uint32_t seed,
                      uint8_t *trigger, int *trigger_len);

// A bitmap node deeper than the maximum, reached by a goto from a depth-64
// leaf. The trigger is the leaf's bytes and the goto's byte.
int imd_image_corrupt_deep(imd_image_t *image, uint32_t seed, uint8_t *trigger, int *trigger_len);

// A depth-64 bitmap node with a child of depth 65 on a line appended to the
// image. It is numbered apart from the kinds above, so that kinds added
// there do not take its number.
enum { IMD_BAD_DEEP_BITMAP = 32 };

// Legal encodings that the builder never writes, given through
// imd_image_corrupt to every site of the kind in a built image. The image
// still reports exactly the matches of its patterns, and the trigger reaches
// one site picked by the seed.
enum imd_odd {
  IMD_ODD_SLOT_HIGH = 40,  // bits 28:22 set in every slot that holds a line
  IMD_ODD_PAST_STATES,     // out bits and chain bytes set past the states of every path line
  IMD_ODD_INLINE_NO_OUT,   // inline IDs and a list pointer on every bitmap node with out clear
  IMD_ODD_LIST_EMPTY,      // a list line of no IDs at the end of every pattern's own list lines
  IMD_ODD_LIST_CUT         // cont above 0 on every lone list line with next_vld clear
};

// REFERENCE WALK
// imd_walk over the image lines, a region of limit lines from line 0.
// Matches beyond max_matches are counted but not written.
int imd_image_walk(const imd_image_t *image, uint32_t limit, imd_state_t start,
                   const uint8_t *bytes, int len, int own_lo, int own_hi,
                   imd_match_t *matches, uint32_t max_matches, imd_walk_t *result);

const char *imd_result_text(int code);

#ifdef __cplusplus
}
#endif

#endif
