#include "imd_image.h"

#include <stdlib.h>
#include <string.h>

typedef struct {
  uint64_t  bitmap[4];
  int32_t  *kids;        // sorted by byte
  uint32_t  n_kids;
  uint32_t  cap_kids;
  uint32_t  depth;
  uint32_t  line;
  uint32_t  pos;         // position in its path node
  int32_t   head;        // state at the start of its line
  int       path;        // held in a path node
  int       leaf;        // leaf state s_n of its path node: LEAF_IDS or LEAF_LIST
  int       fdepth1;     // line of a path node: failures without a slot to depth 1
  int32_t   parent;
  int32_t   fail;
  int32_t   dict;        // nearest pattern node on the failure chain, or -1
  int32_t   pattern;     // pattern ending here, or -1
  uint8_t   byte;
} node_t;

typedef struct {
  int32_t   node;
  uint32_t *ids;
  uint32_t  n_ids;
  uint32_t  cap_ids;
  int       target;      // dictionary suffix of some state
  uint32_t  first_id;    // first ID held in list lines
  uint32_t  list_first;  // line of the first list line, 0 when none
  uint32_t  list_lines;
} pattern_t;

struct imd_image {
  node_t    *nodes;
  uint32_t   n_nodes;
  uint32_t   cap_nodes;
  pattern_t *patterns;
  uint32_t   n_patterns;
  uint32_t   cap_patterns;
  uint32_t   n_rules;
  int        built;
  int        paths;      // build path nodes
  int        fdepth1;    // fdepth1 of the path line being laid out
  int        no_leaves;  // layouts for the count only
  int        no_implicit;
  int        no_inline;  // every own ID in list lines
  uint32_t   n_lines;
  uint32_t   bitmap_lines;
  uint32_t   path_lines;
  uint32_t   list_lines;
  uint8_t   *lines;
  int32_t   *node_of_line;
  int32_t   *order;      // breadth-first node order
  uint64_t  *rules_seen; // one bit per rule ID until the build
};

#define put_field imd_put_field
#define get_field imd_get_field

// Field positions of bitmap_node_t, list_line_t and header_line_t
#define F_KIND      IMD_F_KIND
#define F_DEPTH     IMD_F_DEPTH
#define N_OUT       IMD_N_OUT
#define N_NINLINE   IMD_N_NINLINE
#define N_CHILD     IMD_N_CHILD
#define N_FAIL      IMD_N_FAIL
#define N_LIST      IMD_N_LIST
#define N_LISTVLD   IMD_N_LISTVLD
#define F_IDS_LSB   IMD_F_IDS_LSB
#define N_BITMAP    IMD_N_BITMAP_LSB
#define L_NIDS      IMD_L_NIDS
#define L_NEXT      IMD_L_NEXT
#define L_NEXTVLD   IMD_L_NEXTVLD
#define L_CONT      IMD_L_CONT
#define H_MAGIC     IMD_H_MAGIC
#define H_VERSION   IMD_H_VERSION
#define H_NLINES    IMD_H_NLINES
#define H_NPATTERNS IMD_H_NPATTERNS

// TRIE
static int has_child(const node_t *node, unsigned byte)
{
  return (int)((node->bitmap[byte >> 6] >> (byte & 63)) & 1u);
}

static unsigned rank_of(const uint64_t *bitmap, unsigned byte)
{
  unsigned rank = 0;
  for (unsigned word = 0; word < (byte >> 6); word++)
    rank += (unsigned)__builtin_popcountll(bitmap[word]);
  if (byte & 63)
    rank += (unsigned)__builtin_popcountll(bitmap[byte >> 6] & ((1ull << (byte & 63)) - 1));
  return rank;
}

static int32_t child_of(const imd_image_t *image, int32_t node, unsigned byte)
{
  const node_t *n = &image->nodes[node];
  if (!has_child(n, byte))
    return -1;
  return n->kids[rank_of(n->bitmap, byte)];
}

static int32_t new_node(imd_image_t *image, int32_t parent, uint8_t byte)
{
  if (image->n_nodes == image->cap_nodes) {
    image->cap_nodes = image->cap_nodes ? 2 * image->cap_nodes : 1024;
    image->nodes = (node_t *)realloc(image->nodes, image->cap_nodes * sizeof(node_t));
  }
  int32_t index = (int32_t)image->n_nodes++;
  node_t *n = &image->nodes[index];
  memset(n, 0, sizeof(*n));
  n->parent = parent;
  n->byte = byte;
  n->depth = parent < 0 ? 0 : image->nodes[parent].depth + 1;
  n->fail = 0;
  n->dict = -1;
  n->pattern = -1;
  return index;
}

static int32_t add_child(imd_image_t *image, int32_t parent, uint8_t byte)
{
  int32_t index = new_node(image, parent, byte);
  node_t *p = &image->nodes[parent];
  unsigned rank = rank_of(p->bitmap, byte);
  if (p->n_kids == p->cap_kids) {
    p->cap_kids = p->cap_kids ? 2 * p->cap_kids : 2;
    p->kids = (int32_t *)realloc(p->kids, p->cap_kids * sizeof(int32_t));
  }
  memmove(&p->kids[rank + 1], &p->kids[rank], (p->n_kids - rank) * sizeof(int32_t));
  p->kids[rank] = index;
  p->n_kids++;
  p->bitmap[byte >> 6] |= 1ull << (byte & 63);
  return index;
}

imd_image_t *imd_image_new(void)
{
  imd_image_t *image = (imd_image_t *)calloc(1, sizeof(*image));
  image->paths = IMD_PATHS_DEFAULT;
  new_node(image, -1, 0);
  return image;
}

void imd_image_free(imd_image_t *image)
{
  if (!image)
    return;
  for (uint32_t i = 0; i < image->n_nodes; i++)
    free(image->nodes[i].kids);
  for (uint32_t i = 0; i < image->n_patterns; i++)
    free(image->patterns[i].ids);
  free(image->nodes);
  free(image->patterns);
  free(image->lines);
  free(image->node_of_line);
  free(image->order);
  free(image->rules_seen);
  free(image);
}

int imd_image_add(imd_image_t *image, const uint8_t *bytes, int len, uint32_t rule)
{
  if (image->built || len < 1 || len > IMD_MAX_DEPTH || rule >= (1u << 20))
    return IMD_ERR_ARG;

  // A rule ID names one byte string, once, so that it is reported once
  if (!image->rules_seen)
    image->rules_seen = (uint64_t *)calloc((1u << 20) / 64, sizeof(uint64_t));
  if ((image->rules_seen[rule >> 6] >> (rule & 63)) & 1u)
    return IMD_ERR_ARG;
  image->rules_seen[rule >> 6] |= 1ull << (rule & 63);

  int32_t node = 0;
  for (int i = 0; i < len; i++) {
    int32_t next = child_of(image, node, bytes[i]);
    node = next >= 0 ? next : add_child(image, node, bytes[i]);
  }

  node_t *n = &image->nodes[node];
  if (n->pattern < 0) {
    if (image->n_patterns == image->cap_patterns) {
      image->cap_patterns = image->cap_patterns ? 2 * image->cap_patterns : 256;
      image->patterns = (pattern_t *)realloc(image->patterns, image->cap_patterns * sizeof(pattern_t));
    }
    n->pattern = (int32_t)image->n_patterns++;
    pattern_t *p = &image->patterns[n->pattern];
    memset(p, 0, sizeof(*p));
    p->node = node;
  }

  pattern_t *p = &image->patterns[n->pattern];
  if (p->n_ids == p->cap_ids) {
    p->cap_ids = p->cap_ids ? 2 * p->cap_ids : 1;
    p->ids = (uint32_t *)realloc(p->ids, p->cap_ids * sizeof(uint32_t));
  }
  p->ids[p->n_ids++] = rule;
  image->n_rules++;
  return IMD_OK;
}

// LAYOUT
static int is_out(const node_t *n)
{
  return n->pattern >= 0 || n->dict >= 0;
}

enum { LEAF_NONE = 0, LEAF_IDS, LEAF_LIST };

// Failure a path line gives a state without a slot, -1 when there is none
static int32_t implicit_fail(const imd_image_t *image, const node_t *n)
{
  if (!image->fdepth1)
    return 0;
  int32_t depth1 = child_of(image, 0, n->byte);
  return depth1 >= 0 ? depth1 : 0;
}

static int needs_fail_slot(const imd_image_t *image, const node_t *n)
{
  return n->fail != implicit_fail(image, n);
}

// Output of the depth-1 node of the last byte, read from that bitmap node
static int implicit_out(const imd_image_t *image, const node_t *n)
{
  if (n->pattern >= 0 || n->dict < 0 || image->no_implicit)
    return 0;
  const node_t *d = &image->nodes[n->dict];
  return d->depth == 1 && !(image->paths && d->n_kids == 1);
}

// Slots of a chain state with a goto
static uint32_t chain_slots(const imd_image_t *image, const node_t *n)
{
  uint32_t out = (n->pattern >= 0 || n->dict >= 0) && !implicit_out(image, n);
  return (uint32_t)needs_fail_slot(image, n) + out;
}

// Leaf held in the line with the slots left, LEAF_NONE when it does not fit
static int leaf_mode(const imd_image_t *image, const node_t *n, uint32_t free)
{
  uint32_t fail = (uint32_t)needs_fail_slot(image, n);
  if (free < fail)
    return LEAF_NONE;
  free -= fail;
  uint32_t ids = image->patterns[n->pattern].n_ids;
  if (!image->no_inline && ids <= IMD_PATH_SLOTS && ids + (n->dict >= 0) <= free)
    return LEAF_IDS;
  return free >= 1 ? LEAF_LIST : LEAF_NONE;
}

// Own IDs inline in a bitmap node or a leaf
static uint32_t inline_ids(const imd_image_t *image, const node_t *n)
{
  if (n->pattern < 0 || image->no_inline || (n->path && n->leaf != LEAF_IDS))
    return 0;
  uint32_t count = image->patterns[n->pattern].n_ids;
  return count < IMD_INLINE_IDS ? count : IMD_INLINE_IDS;
}

// First list line after the IDs a state reports inline
static uint32_t list_start_for_node(const imd_image_t *image, int32_t node)
{
  const node_t *n = &image->nodes[node];
  if (n->pattern >= 0) {
    const pattern_t *p = &image->patterns[n->pattern];
    uint32_t shown = inline_ids(image, n);
    if (p->n_ids > shown)
      return p->list_first + (shown - p->first_id) / IMD_IDS_PER_LINE;
  }
  if (n->dict >= 0)
    return image->patterns[image->nodes[n->dict].pattern].list_first;
  return 0;
}

static void encode_bitmap(imd_image_t *image, int32_t node)
{
  const node_t *n = &image->nodes[node];
  uint8_t *line = &image->lines[(size_t)n->line * IMD_LINE_BYTES];

  put_field(line, F_KIND, IMD_KIND_BITMAP);
  put_field(line, F_DEPTH, n->depth);
  put_field(line, N_OUT, is_out(n) ? 1 : 0);
  put_field(line, N_CHILD, n->n_kids ? image->nodes[n->kids[0]].line : 0);
  put_field(line, N_FAIL, node == 0 ? IMD_ROOT_LINE : image->nodes[n->fail].line);

  uint32_t n_inline = inline_ids(image, n);
  put_field(line, N_NINLINE, n_inline);
  for (uint32_t i = 0; i < n_inline; i++)
    put_field(line, F_IDS_LSB + 20 * i, 20, image->patterns[n->pattern].ids[i]);

  uint32_t list = list_start_for_node(image, node);
  if (list) {
    put_field(line, N_LIST, list);
    put_field(line, N_LISTVLD, 1);
  }

  for (unsigned byte = 0; byte < 256; byte++)
    if (has_child(n, byte))
      put_field(line, N_BITMAP + byte, 1, 1);
}

typedef struct {
  uint8_t *line;
  uint32_t used;
} slots_t;

static void put_slot(slots_t *slots, unsigned tag, uint32_t state, uint32_t value)
{
  unsigned lsb = IMD_P_SLOT_LSB + IMD_SLOT_BITS * slots->used++;
  put_field(slots->line, lsb + IMD_S_TAG, tag);
  put_field(slots->line, lsb + IMD_S_STATE, state);
  put_field(slots->line, lsb + IMD_S_VALUE, value);
}

// The chain starts at head and runs down the only child of each state
static void encode_path(imd_image_t *image, int32_t head)
{
  const node_t *h = &image->nodes[head];
  uint8_t *line = &image->lines[(size_t)h->line * IMD_LINE_BYTES];
  slots_t slots = {line, 0};
  uint32_t n = 0;

  put_field(line, F_KIND, IMD_KIND_PATH);
  put_field(line, F_DEPTH, h->depth);
  put_field(line, IMD_P_LEAD, h->byte);
  image->fdepth1 = h->fdepth1;
  put_field(line, IMD_P_FDEPTH1, (uint64_t)image->fdepth1);
  for (int32_t v = head;; n++) {
    const node_t *s = &image->nodes[v];
    if (needs_fail_slot(image, s))
      put_slot(&slots, IMD_TAG_FAIL, n, image->nodes[s->fail].line);

    // leaf s_n
    if (s->n_kids == 0) {
      const pattern_t *p = &image->patterns[s->pattern];
      put_field(line, IMD_P_LEAF, 1);
      put_field(line, IMD_P_OUT_LSB + n, 1, 1);
      if (s->leaf == LEAF_IDS) {
        put_slot(&slots, IMD_TAG_IDS1 + p->n_ids - 1, n, p->ids[0]);
        for (uint32_t i = 1; i < p->n_ids; i++)
          put_slot(&slots, IMD_TAG_EMPTY, 0, p->ids[i]);
      }
      uint32_t list = list_start_for_node(image, v);
      if (list)
        put_slot(&slots, IMD_TAG_LIST, n, list);
      break;
    }

    int32_t child = s->kids[0];
    put_field(line, IMD_P_BYTES_LSB + 8 * n, 8, image->nodes[child].byte);
    if (is_out(s)) {
      put_field(line, IMD_P_OUT_LSB + n, 1, 1);
      if (!implicit_out(image, s))
        put_slot(&slots, IMD_TAG_LIST, n, list_start_for_node(image, v));
    }
    if (image->nodes[child].head == child) {
      put_field(line, IMD_P_NEXT, image->nodes[child].line);
      n++;
      break;
    }
    v = child;
  }
  put_field(line, IMD_P_N, n);
}

static void encode_list(imd_image_t *image, const pattern_t *p)
{
  const node_t *n = &image->nodes[p->node];
  uint32_t suffix = n->dict >= 0 ? image->patterns[image->nodes[n->dict].pattern].list_first : 0;

  for (uint32_t k = 0; k < p->list_lines; k++) {
    uint8_t *line = &image->lines[(size_t)(p->list_first + k) * IMD_LINE_BYTES];
    uint32_t first = p->first_id + k * IMD_IDS_PER_LINE;
    uint32_t count = p->n_ids - first;
    if (count > IMD_IDS_PER_LINE)
      count = IMD_IDS_PER_LINE;

    put_field(line, F_KIND, IMD_KIND_LIST);
    put_field(line, F_DEPTH, n->depth);
    put_field(line, L_NIDS, count);
    for (uint32_t i = 0; i < count; i++)
      put_field(line, F_IDS_LSB + 20 * i, 20, p->ids[first + i]);
    put_field(line, L_CONT, p->list_lines - 1 - k);
    if (k + 1 < p->list_lines) {
      put_field(line, L_NEXT, p->list_first + k + 1);
      put_field(line, L_NEXTVLD, 1);
    } else if (suffix) {
      put_field(line, L_NEXT, suffix);
      put_field(line, L_NEXTVLD, 1);
    }
  }
}

// Failure and dictionary-suffix links over the breadth-first order
static void link_states(imd_image_t *image)
{
  image->order = (int32_t *)malloc(image->n_nodes * sizeof(int32_t));
  uint32_t head = 0, tail = 0;
  image->order[tail++] = 0;
  while (head < tail) {
    int32_t u = image->order[head++];
    node_t *un = &image->nodes[u];
    for (uint32_t k = 0; k < un->n_kids; k++) {
      int32_t v = un->kids[k];
      node_t *vn = &image->nodes[v];
      image->order[tail++] = v;
      if (u == 0) {
        vn->fail = 0;
      } else {
        int32_t f = un->fail;
        while (f != 0 && !has_child(&image->nodes[f], vn->byte))
          f = image->nodes[f].fail;
        int32_t next = child_of(image, f, vn->byte);
        vn->fail = next >= 0 ? next : 0;
      }
      const node_t *fn = &image->nodes[vn->fail];
      vn->dict = vn->fail == 0 ? -1 : (fn->pattern >= 0 ? vn->fail : fn->dict);
    }
  }
}

// Gather a chain from head: single-child states, no failure target after
// s_0, at most 42 states and three slots, and the leaf after them when it
// fits. Returns the states gathered, the leaf counted. With commit, every
// state takes the line of head and its position, and next is the state
// after the chain, or -1 when the chain ends on a leaf it holds.
static uint32_t gather_chain(imd_image_t *image, int32_t head, const uint8_t *fail_target,
                             int commit, int32_t *next)
{
  uint32_t used = 0;
  int32_t v = head;
  for (uint32_t pos = 0;; pos++) {
    node_t *s = &image->nodes[v];
    if (commit) {
      s->head = head;
      s->pos = pos;
      s->path = 1;
    }
    used += chain_slots(image, s);
    int32_t child = s->kids[0];
    node_t *c = &image->nodes[child];
    if (c->n_kids == 0 && !fail_target[child] && !image->no_leaves) {
      int mode = leaf_mode(image, c, IMD_PATH_SLOTS - used);
      if (mode != LEAF_NONE) {
        if (commit) {
          c->head = head;
          c->pos = pos + 1;
          c->path = 1;
          c->leaf = mode;
          *next = -1;
        }
        return pos + 2;
      }
    }
    if (pos + 1 == IMD_PATH_STATES || c->n_kids != 1 || fail_target[child] ||
        used + chain_slots(image, c) > IMD_PATH_SLOTS) {
      if (commit)
        *next = child;
      return pos + 1;
    }
    v = child;
  }
}

// The line's fdepth1 is the one that holds more of the chain, clear on a tie
static int32_t place_chain(imd_image_t *image, int32_t head, const uint8_t *fail_target)
{
  int32_t next = -1;
  image->fdepth1 = 0;
  uint32_t to_root = gather_chain(image, head, fail_target, 0, &next);
  image->fdepth1 = 1;
  uint32_t to_depth1 = gather_chain(image, head, fail_target, 0, &next);
  image->fdepth1 = to_depth1 > to_root;
  image->nodes[head].fdepth1 = image->fdepth1;
  gather_chain(image, head, fail_target, 1, &next);
  return next;
}

// Line starts in order of depth. The children of a bitmap node sit on
// consecutive lines, and the root children and depth-2 line starts come
// first, so the hot lines spread evenly over the banks.
static uint32_t place_nodes(imd_image_t *image)
{
  uint8_t *fail_target = (uint8_t *)calloc(image->n_nodes, 1);
  for (uint32_t i = 1; i < image->n_nodes; i++)
    fail_target[image->nodes[i].fail] = 1;

  uint32_t *count = (uint32_t *)calloc(IMD_MAX_DEPTH + 2, sizeof(uint32_t));
  int32_t **bucket = (int32_t **)calloc(IMD_MAX_DEPTH + 2, sizeof(int32_t *));
  for (uint32_t d = 0; d <= IMD_MAX_DEPTH; d++)
    bucket[d] = (int32_t *)malloc(image->n_nodes * sizeof(int32_t));
  bucket[0][count[0]++] = 0;

  uint32_t line = IMD_ROOT_LINE;
  for (uint32_t d = 0; d <= IMD_MAX_DEPTH; d++)
    for (uint32_t k = 0; k < count[d]; k++) {
      int32_t v = bucket[d][k];
      node_t *n = &image->nodes[v];
      n->line = line++;
      n->head = v;
      n->pos = 0;
      if (v != 0 && n->n_kids == 1 && image->paths) {
        int32_t next = place_chain(image, v, fail_target);
        for (int32_t s = v; s != next; s = image->nodes[s].kids[0]) {
          image->nodes[s].line = n->line;
          if (image->nodes[s].n_kids == 0)
            break;
        }
        if (next >= 0) {
          bucket[image->nodes[next].depth][count[image->nodes[next].depth]++] = next;
          image->nodes[next].head = next;
        }
        image->path_lines++;
      } else {
        for (uint32_t j = 0; j < n->n_kids; j++) {
          int32_t c = n->kids[j];
          image->nodes[c].head = c;
          bucket[d + 1][count[d + 1]++] = c;
        }
        image->bitmap_lines++;
      }
    }

  for (uint32_t d = 0; d <= IMD_MAX_DEPTH; d++)
    free(bucket[d]);
  free(bucket);
  free(count);
  free(fail_target);
  return line;
}

int imd_image_build(imd_image_t *image)
{
  if (image->built)
    return IMD_ERR_ARG;
  image->built = 1;
  free(image->rules_seen);
  image->rules_seen = NULL;
  link_states(image);
  uint32_t next_line = place_nodes(image);

  // Every dictionary-suffix target holds all of its IDs in list lines,
  // inline copies included, because a suffix link enters the list and
  // never reads the target's node. A pattern inside a chain, or on a leaf
  // without its IDs inline, lists all of its IDs. A leaf with its IDs
  // inline lists none, and a bitmap node lists those past the inline ones.
  for (uint32_t i = 0; i < image->n_nodes; i++)
    if (image->nodes[i].dict >= 0)
      image->patterns[image->nodes[image->nodes[i].dict].pattern].target = 1;

  int result = IMD_OK;
  for (uint32_t i = 0; i < image->n_patterns; i++) {
    pattern_t *p = &image->patterns[i];
    const node_t *n = &image->nodes[p->node];
    if (p->target || image->no_inline || (n->path && n->leaf != LEAF_IDS))
      p->first_id = 0;
    else
      p->first_id = n->leaf == LEAF_IDS ? p->n_ids : IMD_INLINE_IDS;
    if (p->n_ids > p->first_id) {
      p->list_lines = (p->n_ids - p->first_id + IMD_IDS_PER_LINE - 1) / IMD_IDS_PER_LINE;
      p->list_first = next_line;
      next_line += p->list_lines;
      image->list_lines += p->list_lines;
      if (p->list_lines > 64)
        result = IMD_ERR_LIST;
    }
  }
  image->n_lines = next_line;

  // list lines walked per output
  uint32_t *chain = (uint32_t *)calloc(image->n_nodes, sizeof(uint32_t));
  for (uint32_t i = 0; i < image->n_nodes; i++) {
    int32_t v = image->order[i];
    const node_t *n = &image->nodes[v];
    uint32_t below = n->dict >= 0 ? chain[n->dict] : 0;
    uint32_t own = 0;
    if (n->pattern >= 0) {
      const pattern_t *p = &image->patterns[n->pattern];
      chain[v] = p->list_lines + below;
      uint32_t listed = p->n_ids - inline_ids(image, n);
      own = (listed + IMD_IDS_PER_LINE - 1) / IMD_IDS_PER_LINE;
    }
    if (own + below > IMD_MAX_LIST)
      result = IMD_ERR_LIST;
  }
  free(chain);

  if (result != IMD_OK)
    return result;
  if (image->n_lines > IMD_MAX_LINES)
    return IMD_ERR_TOO_BIG;

  // lines
  image->lines = (uint8_t *)calloc(image->n_lines, IMD_LINE_BYTES);
  image->node_of_line = (int32_t *)malloc(image->n_lines * sizeof(int32_t));
  for (uint32_t i = 0; i < image->n_lines; i++)
    image->node_of_line[i] = -1;

  put_field(image->lines, F_KIND, IMD_KIND_HEADER);
  put_field(image->lines, H_MAGIC, IMD_MAGIC);
  put_field(image->lines, H_VERSION, IMD_VERSION);
  put_field(image->lines, H_NLINES, image->n_lines);
  put_field(image->lines, H_NPATTERNS, image->n_rules);

  for (uint32_t i = 0; i < image->n_nodes; i++) {
    const node_t *n = &image->nodes[i];
    if (n->head != (int32_t)i)
      continue;
    image->node_of_line[n->line] = (int32_t)i;
    if (n->path)
      encode_path(image, (int32_t)i);
    else
      encode_bitmap(image, (int32_t)i);
  }
  for (uint32_t i = 0; i < image->n_patterns; i++)
    encode_list(image, &image->patterns[i]);
  return IMD_OK;
}

int imd_image_set_paths(imd_image_t *image, int on)
{
  if (image->built)
    return IMD_ERR_ARG;
  image->paths = on;
  return IMD_OK;
}

int imd_image_set_layout(imd_image_t *image, int leaves, int implicit)
{
  if (image->built)
    return IMD_ERR_ARG;
  image->no_leaves = !leaves;
  image->no_implicit = !implicit;
  return IMD_OK;
}

int imd_image_set_inline(imd_image_t *image, int on)
{
  if (image->built)
    return IMD_ERR_ARG;
  image->no_inline = !on;
  return IMD_OK;
}

// Two chains of up to 17 states per line, leaves held and never a split for
// pointers, so the count is a lower bound for that layout
static uint32_t two_chain_lines(const imd_image_t *image)
{
  uint32_t halves = 0;
  uint32_t lines = 1 + image->list_lines;
  for (uint32_t i = 0; i < image->n_nodes; i++) {
    const node_t *n = &image->nodes[i];
    const node_t *p = n->parent >= 0 ? &image->nodes[n->parent] : NULL;
    if (n->n_kids != 1 || i == 0) {
      if (n->n_kids > 0 || i == 0 || !p || p->n_kids != 1 || n->parent == 0)
        lines++;
      continue;
    }
    if (p && p->n_kids == 1 && n->parent != 0)
      continue;
    uint32_t states = 0;
    for (int32_t v = (int32_t)i; image->nodes[v].n_kids == 1; v = image->nodes[v].kids[0])
      states++;
    halves += (states + 16) / 17;
  }
  return lines + (halves + 1) / 2;
}

// Slots and implicit links in the path lines, read from the lines
static uint32_t line_count(const imd_image_t *image, int what)
{
  uint32_t count = 0;
  for (uint32_t l = 0; image->lines && l < image->n_lines; l++) {
    const uint8_t *line = &image->lines[(size_t)l * IMD_LINE_BYTES];
    if (get_field(line, F_KIND) != IMD_KIND_PATH)
      continue;
    uint32_t positions = (uint32_t)(get_field(line, IMD_P_N) + get_field(line, IMD_P_LEAF));
    uint64_t owned = 0;
    for (unsigned k = 0; k < IMD_PATH_SLOTS; k++) {
      unsigned lsb = IMD_P_SLOT_LSB + IMD_SLOT_BITS * k;
      unsigned tag = (unsigned)get_field(line, lsb + IMD_S_TAG);
      count += what == IMD_COUNT_FAIL_SLOTS && tag == IMD_TAG_FAIL;
      count += what == IMD_COUNT_ID_RUNS && tag >= IMD_TAG_IDS1;
      if (tag == IMD_TAG_LIST || tag >= IMD_TAG_IDS1)
        owned |= 1ull << (unsigned)get_field(line, lsb + IMD_S_STATE);
      if (tag >= IMD_TAG_IDS1)
        k += tag - IMD_TAG_IDS1;
    }
    for (uint32_t i = 0; what == IMD_COUNT_IMPLICIT && i < positions; i++)
      count += get_field(line, IMD_P_OUT_LSB + i, 1) && !((owned >> i) & 1u);
    count += what == IMD_COUNT_FDEPTH1 && get_field(line, IMD_P_FDEPTH1);
  }
  return count;
}

uint32_t imd_image_count(const imd_image_t *image, int what)
{
  switch (what) {
  case IMD_COUNT_BITMAP:     return image->bitmap_lines;
  case IMD_COUNT_PATH:       return image->path_lines;
  case IMD_COUNT_LIST:       return image->list_lines;
  case IMD_COUNT_LEAVES: {
    uint32_t leaves = 0;
    for (uint32_t i = 0; i < image->n_nodes; i++)
      leaves += image->nodes[i].leaf != LEAF_NONE;
    return leaves;
  }
  case IMD_COUNT_TWO_CHAINS: return image->order ? two_chain_lines(image) : 0;
  case IMD_COUNT_INLINE: {
    uint32_t ids = 0;
    for (uint32_t i = 0; i < image->n_nodes; i++)
      ids += inline_ids(image, &image->nodes[i]);
    return ids;
  }
  default:                   return what <= IMD_COUNT_FDEPTH1 ? line_count(image, what) : 0;
  }
}

uint32_t imd_image_lines(const imd_image_t *image)
{
  return image->n_lines;
}

uint32_t imd_image_patterns(const imd_image_t *image)
{
  return image->n_rules;
}

uint32_t imd_image_nodes(const imd_image_t *image)
{
  return image->n_nodes;
}

const uint8_t *imd_image_line(const imd_image_t *image, uint32_t line)
{
  if (!image->lines || line >= image->n_lines)
    return NULL;
  return &image->lines[(size_t)line * IMD_LINE_BYTES];
}

// AC STATE
int imd_image_state(const imd_image_t *image, imd_state_t start, const uint8_t *bytes, int len,
                    imd_state_t *state)
{
  if (!image->lines || start.line >= image->n_lines || image->node_of_line[start.line] < 0)
    return IMD_ERR_ARG;

  int32_t s = image->node_of_line[start.line];
  for (uint32_t pos = 0; pos < start.pos; pos++) {
    if (!image->nodes[s].path || image->nodes[s].n_kids != 1)
      return IMD_ERR_ARG;
    s = image->nodes[s].kids[0];
    if (image->nodes[s].head == s)
      return IMD_ERR_ARG;
  }
  for (int i = 0; i < len; i++) {
    while (s != 0 && !has_child(&image->nodes[s], bytes[i]))
      s = image->nodes[s].fail;
    int32_t next = child_of(image, s, bytes[i]);
    if (next >= 0)
      s = next;
  }
  state->line = image->nodes[s].line;
  state->pos = image->nodes[s].pos;
  state->depth = image->nodes[s].depth;
  return IMD_OK;
}

// CORRUPTION
static uint32_t next_random(uint32_t *seed)
{
  uint32_t x = *seed ? *seed : 0x9E3779B9u;
  x ^= x << 13;
  x ^= x >> 17;
  x ^= x << 5;
  *seed = x;
  return x;
}

static uint8_t *line_of_node(imd_image_t *image, int32_t node)
{
  return &image->lines[(size_t)image->nodes[node].line * IMD_LINE_BYTES];
}

// A random node of the lowest depth at or above min_depth that passes keep
static int32_t pick_node(imd_image_t *image, uint32_t min_depth, uint32_t *seed,
                         int (*keep)(const imd_image_t *, int32_t))
{
  for (uint32_t depth = min_depth; depth <= IMD_MAX_DEPTH; depth++) {
    uint32_t count = 0;
    for (uint32_t i = 0; i < image->n_nodes; i++)
      if (image->nodes[i].depth == depth && (!keep || keep(image, (int32_t)i)))
        count++;
    if (!count)
      continue;
    uint32_t choice = next_random(seed) % count;
    for (uint32_t i = 0; i < image->n_nodes; i++)
      if (image->nodes[i].depth == depth && (!keep || keep(image, (int32_t)i)) && choice-- == 0)
        return (int32_t)i;
  }
  return -1;
}

// Line starts, and bitmap nodes among them
static int keep_head(const imd_image_t *image, int32_t node)
{
  return image->nodes[node].head == node;
}

static int keep_bitmap(const imd_image_t *image, int32_t node)
{
  return keep_head(image, node) && !image->nodes[node].path;
}

static int keep_missing(const imd_image_t *image, int32_t node)
{
  return keep_bitmap(image, node) && image->nodes[node].n_kids < 256;
}

static int keep_parent(const imd_image_t *image, int32_t node)
{
  return keep_bitmap(image, node) && image->nodes[node].n_kids > 0;
}

static int keep_path(const imd_image_t *image, int32_t node)
{
  return keep_head(image, node) && image->nodes[node].path;
}

// A path node with an empty slot, or whose s_0 has a failure slot already
static int fail_slot_of_first(const uint8_t *line)
{
  int empty = -1;
  unsigned covered = 0;
  for (unsigned k = 0; k < IMD_PATH_SLOTS; k++) {
    unsigned lsb = IMD_P_SLOT_LSB + IMD_SLOT_BITS * k;
    unsigned tag = (unsigned)get_field(line, lsb + IMD_S_TAG);
    if (covered) {
      covered--;
      continue;
    }
    if (tag == IMD_TAG_FAIL && get_field(line, lsb + IMD_S_STATE) == 0)
      return (int)k;
    if (tag == IMD_TAG_EMPTY && empty < 0)
      empty = (int)k;
    if (tag >= IMD_TAG_IDS1)
      covered = tag - IMD_TAG_IDS1;
  }
  return empty;
}

static int keep_path_room(const imd_image_t *image, int32_t node)
{
  if (!keep_path(image, node))
    return 0;
  return fail_slot_of_first(&image->lines[(size_t)image->nodes[node].line * IMD_LINE_BYTES]) >= 0;
}

static int keep_leaf_path(const imd_image_t *image, int32_t node)
{
  if (!keep_path(image, node))
    return 0;
  return (int)get_field(&image->lines[(size_t)image->nodes[node].line * IMD_LINE_BYTES], IMD_P_LEAF);
}

// Make s_0 of a path line fail through a slot to target
static void fail_first_to(uint8_t *line, uint32_t target)
{
  unsigned lsb = IMD_P_SLOT_LSB + IMD_SLOT_BITS * (unsigned)fail_slot_of_first(line);
  put_field(line, lsb + IMD_S_TAG, IMD_TAG_FAIL);
  put_field(line, lsb + IMD_S_STATE, 0);
  put_field(line, lsb + IMD_S_VALUE, target);
}

// A byte that leaves s_0 of a path node
static int first_miss(const imd_image_t *image, int32_t node, uint32_t *seed)
{
  return (image->nodes[image->nodes[node].kids[0]].byte + 1 + next_random(seed) % 255) & 255;
}

static int node_bytes(const imd_image_t *image, int32_t node, uint8_t *bytes)
{
  int len = (int)image->nodes[node].depth;
  for (int i = len - 1; i >= 0; i--) {
    bytes[i] = image->nodes[node].byte;
    node = image->nodes[node].parent;
  }
  return len;
}

static int missing_byte(const node_t *a, const node_t *b, uint32_t *seed)
{
  uint32_t start = next_random(seed) & 255u;
  for (uint32_t i = 0; i < 256; i++) {
    unsigned byte = (start + i) & 255u;
    if (!has_child(a, byte) && (!b || !has_child(b, byte)))
      return (int)byte;
  }
  return -1;
}

// The depth-64 bitmap node of a 64-byte pattern gets a child on one byte, a
// bitmap node of depth 65 on a line appended to the image. The goto into it
// is exactly one deeper, so only the depth limit finds it.
static int corrupt_deep_bitmap(imd_image_t *image, uint32_t seed, uint8_t *trigger, int *trigger_len)
{
  int32_t a = pick_node(image, IMD_MAX_DEPTH, &seed, keep_bitmap);
  if (a < 0 || image->n_lines >= IMD_MAX_LINES)
    return IMD_ERR_NO_SITE;

  // appended line, counted in the header
  uint32_t child = image->n_lines++;
  image->lines = (uint8_t *)realloc(image->lines, (size_t)image->n_lines * IMD_LINE_BYTES);
  image->node_of_line = (int32_t *)realloc(image->node_of_line, image->n_lines * sizeof(int32_t));
  image->node_of_line[child] = -1;
  uint8_t *line = &image->lines[(size_t)child * IMD_LINE_BYTES];
  memset(line, 0, IMD_LINE_BYTES);
  put_field(line, F_KIND, IMD_KIND_BITMAP);
  put_field(line, F_DEPTH, IMD_MAX_DEPTH + 1);
  put_field(line, N_FAIL, IMD_ROOT_LINE);
  put_field(image->lines, H_NLINES, image->n_lines);

  // goto from the leaf, whose bitmap was empty
  unsigned byte = next_random(&seed) & 255u;
  uint8_t *node = line_of_node(image, a);
  put_field(node, N_CHILD, child);
  put_field(node, N_BITMAP + byte, 1, 1);

  int len = node_bytes(image, a, trigger);
  trigger[len++] = (uint8_t)byte;
  *trigger_len = len;
  return IMD_OK;
}

// ODD ENCODINGS
// Line appended to the image, counted in the header
static int32_t append_line(imd_image_t *image)
{
  if (image->n_lines >= IMD_MAX_LINES)
    return -1;
  uint32_t index = image->n_lines++;
  image->lines = (uint8_t *)realloc(image->lines, (size_t)image->n_lines * IMD_LINE_BYTES);
  image->node_of_line = (int32_t *)realloc(image->node_of_line, image->n_lines * sizeof(int32_t));
  image->node_of_line[index] = -1;
  memset(&image->lines[(size_t)index * IMD_LINE_BYTES], 0, IMD_LINE_BYTES);
  put_field(image->lines, H_NLINES, image->n_lines);
  return (int32_t)index;
}

// First list line that the output of a state reads, 0 when none
static uint32_t output_list(const imd_image_t *image, int32_t node)
{
  const node_t *n = &image->nodes[node];
  if (!is_out(n))
    return 0;
  if (n->path && n->n_kids > 0 && implicit_out(image, n))
    return list_start_for_node(image, n->dict);
  return list_start_for_node(image, node);
}

// List lines an output reads from line, and whether it passes a marked one
// (2 when the marked line has next_vld set, 1 otherwise)
static uint32_t follow_list(const imd_image_t *image, uint32_t line, const uint8_t *marked, int *seen)
{
  uint32_t count = 0;
  *seen = 0;
  while (line && count <= IMD_MAX_LIST) {
    const uint8_t *data = &image->lines[(size_t)line * IMD_LINE_BYTES];
    int more = (int)get_field(data, L_NEXTVLD);
    count++;
    if (marked && marked[line] && *seen < 1 + more)
      *seen = 1 + more;
    if (!more)
      break;
    line = (uint32_t)get_field(data, L_NEXT);
  }
  return count;
}

// A state whose output passes a marked line, one with next_vld set first
static int32_t pick_output(const imd_image_t *image, const uint8_t *marked, uint32_t *seed)
{
  for (int want = 2; want >= 1; want--) {
    uint32_t count = 0;
    for (int pass = 0; pass < 2; pass++) {
      uint32_t choice = pass ? next_random(seed) % count : 0;
      for (uint32_t i = 1; i < image->n_nodes; i++) {
        int seen;
        follow_list(image, output_list(image, (int32_t)i), marked, &seen);
        if (seen != want)
          continue;
        if (!pass)
          count++;
        else if (choice-- == 0)
          return (int32_t)i;
      }
      if (!count)
        break;
    }
  }
  return -1;
}

static int slot_tag(const uint8_t *line, unsigned k)
{
  return (int)get_field(line, IMD_P_SLOT_LSB + IMD_SLOT_BITS * k + IMD_S_TAG);
}

// Slot of tag 1 or 2 that a path state names, -1 for none
static int line_slot_of(const uint8_t *line, uint32_t pos)
{
  for (unsigned k = 0; k < IMD_PATH_SLOTS; k++) {
    int tag = slot_tag(line, k);
    if ((tag == IMD_TAG_FAIL || tag == IMD_TAG_LIST) &&
        get_field(line, IMD_P_SLOT_LSB + IMD_SLOT_BITS * k + IMD_S_STATE) == pos)
      return (int)k;
    if (tag >= IMD_TAG_IDS1)
      k += (unsigned)(tag - IMD_TAG_IDS1);
  }
  return -1;
}

// The trigger ends one byte past the state, on a byte its chain does not
// continue with, so that a failure slot is taken too
static int odd_slot_high(imd_image_t *image, uint32_t *seed, int32_t *site, int *extra)
{
  uint32_t sites = 0;
  for (uint32_t i = 0; i < image->n_nodes; i++) {
    const node_t *n = &image->nodes[i];
    if (n->head != (int32_t)i || !n->path)
      continue;
    uint8_t *line = line_of_node(image, (int32_t)i);
    for (unsigned k = 0; k < IMD_PATH_SLOTS; k++) {
      int tag = slot_tag(line, k);
      if (tag == IMD_TAG_FAIL || tag == IMD_TAG_LIST)
        put_field(line, IMD_P_SLOT_LSB + IMD_SLOT_BITS * k + 22, 7, 1u | (next_random(seed) & 0x7Eu));
      if (tag >= IMD_TAG_IDS1)
        k += (unsigned)(tag - IMD_TAG_IDS1);
    }
  }

  for (int pass = 0; pass < 2; pass++) {
    uint32_t choice = pass ? next_random(seed) % sites : 0;
    for (uint32_t i = 0; i < image->n_nodes; i++) {
      const node_t *n = &image->nodes[i];
      if (!n->path || line_slot_of(line_of_node(image, (int32_t)i), n->pos) < 0)
        continue;
      if (!pass)
        sites++;
      else if (choice-- == 0)
        *site = (int32_t)i;
    }
    if (!sites)
      return IMD_ERR_NO_SITE;
  }
  const node_t *s = &image->nodes[*site];
  *extra = s->n_kids ? (int)((image->nodes[s->kids[0]].byte + 1 + next_random(seed) % 255) & 255)
                     : (int)(next_random(seed) & 255u);
  return IMD_OK;
}

// Out bits of every position past the line's states and chain bytes from
// byte_n on are set. Behind a leaf, byte_n is the trigger's last byte, which
// a compare at the leaf must not match.
static int odd_past_states(imd_image_t *image, uint32_t *seed, int32_t *site, int *extra)
{
  uint32_t sites = 0;
  for (uint32_t i = 0; i < image->n_nodes; i++)
    sites += image->nodes[i].head == (int32_t)i && image->nodes[i].path;
  if (!sites)
    return IMD_ERR_NO_SITE;
  uint32_t choice = next_random(seed) % sites;

  for (uint32_t i = 0; i < image->n_nodes; i++) {
    const node_t *h = &image->nodes[i];
    if (h->head != (int32_t)i || !h->path)
      continue;
    uint8_t *line = line_of_node(image, (int32_t)i);
    unsigned n = (unsigned)get_field(line, IMD_P_N);
    unsigned leaf = (unsigned)get_field(line, IMD_P_LEAF);
    for (unsigned k = n + leaf; k <= IMD_PATH_STATES; k++)
      put_field(line, IMD_P_OUT_LSB + k, 1, 1);
    for (unsigned k = n; k < IMD_PATH_STATES; k++)
      put_field(line, IMD_P_BYTES_LSB + 8 * k, 8, next_random(seed) & 255u);
    if (choice-- != 0)
      continue;

    // last state of the line, or the head of next
    int32_t v = (int32_t)i;
    while (image->nodes[v].n_kids && image->nodes[image->nodes[v].kids[0]].head == (int32_t)i)
      v = image->nodes[v].kids[0];
    if (image->nodes[v].n_kids) {
      *site = image->nodes[v].kids[0];
      continue;
    }
    *site = v;
    *extra = n < IMD_PATH_STATES ? (int)get_field(line, IMD_P_BYTES_LSB + 8 * n, 8)
                                 : (int)(next_random(seed) & 255u);
  }
  return IMD_OK;
}

// The list pointer leads to a list line of the image, so that a lane that
// read it would report IDs
static int odd_inline_no_out(imd_image_t *image, uint32_t *seed, int32_t *site, int *extra)
{
  uint32_t lists = 0, sites = 0;
  for (uint32_t i = 0; i < image->n_patterns; i++)
    lists += image->patterns[i].list_lines > 0;

  for (uint32_t i = 0; i < image->n_nodes; i++) {
    const node_t *n = &image->nodes[i];
    if (n->head != (int32_t)i || n->path || is_out(n))
      continue;
    uint8_t *line = line_of_node(image, (int32_t)i);
    unsigned count = 1 + next_random(seed) % IMD_INLINE_IDS;
    put_field(line, N_NINLINE, count);
    for (unsigned k = 0; k < count; k++)
      put_field(line, F_IDS_LSB + 20 * k, 20, next_random(seed) & 0xFFFFFu);
    uint32_t list = 1 + next_random(seed) % (image->n_lines - 1);
    if (lists) {
      uint32_t pick = next_random(seed) % lists;
      for (uint32_t p = 0; p < image->n_patterns; p++)
        if (image->patterns[p].list_lines > 0 && pick-- == 0)
          list = image->patterns[p].list_first;
    }
    put_field(line, N_LIST, list);
    put_field(line, N_LISTVLD, 1);
    sites += i != 0;
  }

  if (!sites)
    return IMD_ERR_NO_SITE;
  uint32_t choice = next_random(seed) % sites;
  for (uint32_t i = 1; i < image->n_nodes && *site < 0; i++) {
    const node_t *n = &image->nodes[i];
    if (n->head == (int32_t)i && !n->path && !is_out(n) && choice-- == 0)
      *site = (int32_t)i;
  }
  *extra = (int)(next_random(seed) & 255u);
  return IMD_OK;
}

// The appended line takes the last line's link, and the pattern's counts
// rise by one. Its ID fields hold junk that n_ids 0 leaves unread.
static int odd_list_empty(imd_image_t *image, uint32_t *seed, int32_t *site)
{
  uint8_t *marked = (uint8_t *)calloc(IMD_MAX_LINES, 1);
  for (uint32_t i = 0; i < image->n_patterns; i++) {
    const pattern_t *p = &image->patterns[i];
    if (p->list_lines == 0 || p->list_lines >= 64)
      continue;
    int32_t empty = append_line(image);
    if (empty < 0)
      break;
    marked[empty] = 1;
    for (uint32_t k = 0; k < p->list_lines; k++) {
      uint8_t *line = &image->lines[(size_t)(p->list_first + k) * IMD_LINE_BYTES];
      put_field(line, L_CONT, get_field(line, L_CONT) + 1);
    }
    uint8_t *last = &image->lines[(size_t)(p->list_first + p->list_lines - 1) * IMD_LINE_BYTES];
    uint8_t *line = &image->lines[(size_t)empty * IMD_LINE_BYTES];
    put_field(line, F_KIND, IMD_KIND_LIST);
    put_field(line, F_DEPTH, image->nodes[p->node].depth);
    for (unsigned k = 0; k < IMD_IDS_PER_LINE; k++)
      put_field(line, F_IDS_LSB + 20 * k, 20, next_random(seed) & 0xFFFFFu);
    put_field(line, L_NEXT, get_field(last, L_NEXT));
    put_field(line, L_NEXTVLD, get_field(last, L_NEXTVLD));
    put_field(last, L_NEXT, (uint64_t)empty);
    put_field(last, L_NEXTVLD, 1);
  }

  // every output still within its list-line bound
  int result = IMD_OK;
  for (uint32_t i = 1; i < image->n_nodes && result == IMD_OK; i++) {
    int seen;
    if (follow_list(image, output_list(image, (int32_t)i), NULL, &seen) > IMD_MAX_LIST)
      result = IMD_ERR_LIST;
  }
  if (result == IMD_OK) {
    *site = pick_output(image, marked, seed);
    if (*site < 0)
      result = IMD_ERR_NO_SITE;
  }
  free(marked);
  return result;
}

// A lone list line is the first line of every output that reads it, so no
// line before it expects its cont. Its next leads to itself.
static int odd_list_cut(imd_image_t *image, uint32_t *seed, int32_t *site)
{
  uint8_t *marked = (uint8_t *)calloc(image->n_lines, 1);
  for (uint32_t i = 0; i < image->n_patterns; i++) {
    const pattern_t *p = &image->patterns[i];
    uint8_t *line = &image->lines[(size_t)p->list_first * IMD_LINE_BYTES];
    if (p->list_lines != 1 || get_field(line, L_NEXTVLD))
      continue;
    marked[p->list_first] = 1;
    put_field(line, L_CONT, 1 + next_random(seed) % 63);
    put_field(line, L_NEXT, p->list_first);
  }
  *site = pick_output(image, marked, seed);
  free(marked);
  return *site < 0 ? IMD_ERR_NO_SITE : IMD_OK;
}

static int odd_encoding(imd_image_t *image, int kind, uint32_t seed, uint8_t *trigger, int *trigger_len)
{
  int32_t site = -1;
  int extra = -1;
  int result;

  switch (kind) {
  case IMD_ODD_SLOT_HIGH:     result = odd_slot_high(image, &seed, &site, &extra); break;
  case IMD_ODD_PAST_STATES:   result = odd_past_states(image, &seed, &site, &extra); break;
  case IMD_ODD_INLINE_NO_OUT: result = odd_inline_no_out(image, &seed, &site, &extra); break;
  case IMD_ODD_LIST_EMPTY:    result = odd_list_empty(image, &seed, &site); break;
  case IMD_ODD_LIST_CUT:      result = odd_list_cut(image, &seed, &site); break;
  default:                    return IMD_ERR_ARG;
  }
  if (result != IMD_OK)
    return result;

  int len = node_bytes(image, site, trigger);
  if (extra >= 0)
    trigger[len++] = (uint8_t)extra;
  *trigger_len = len;
  return IMD_OK;
}

int imd_image_corrupt(imd_image_t *image, int kind, uint32_t seed,
                      uint8_t *trigger, int *trigger_len)
{
  if (!image->lines)
    return IMD_ERR_ARG;
  seed = seed * 2654435761u + 1u;
  if (kind == IMD_BAD_DEEP_BITMAP)
    return corrupt_deep_bitmap(image, seed, trigger, trigger_len);
  if (kind >= IMD_ODD_SLOT_HIGH && kind <= IMD_ODD_LIST_CUT)
    return odd_encoding(image, kind, seed, trigger, trigger_len);

  int32_t a = -1;
  int32_t b = -1;
  int extra = -1;

  switch (kind) {
  case IMD_BAD_FAIL_DEEPER: {
    a = pick_node(image, 2, &seed, keep_missing);
    if (a < 0)
      return IMD_ERR_NO_SITE;
    b = pick_node(image, image->nodes[a].depth, &seed, keep_head);
    if (b == a)
      b = image->nodes[a].n_kids ? image->nodes[a].kids[0] : -1;
    if (b < 0)
      return IMD_ERR_NO_SITE;
    extra = missing_byte(&image->nodes[a], NULL, &seed);
    put_field(line_of_node(image, a), N_FAIL, image->nodes[b].line);
    break;
  }

  case IMD_BAD_FAIL_LOOP: {
    a = pick_node(image, 3, &seed, keep_missing);
    if (a < 0)
      a = pick_node(image, 2, &seed, keep_missing);
    if (a < 0)
      return IMD_ERR_NO_SITE;
    for (uint32_t tries = 0; tries < 64 && extra < 0; tries++) {
      uint32_t depth = image->nodes[a].depth;
      b = pick_node(image, depth > 2 ? 2 + next_random(&seed) % (depth - 2) : 1, &seed, keep_bitmap);
      if (b >= 0 && image->nodes[b].depth < image->nodes[a].depth)
        extra = missing_byte(&image->nodes[a], &image->nodes[b], &seed);
    }
    if (extra < 0)
      return IMD_ERR_NO_SITE;
    put_field(line_of_node(image, a), N_FAIL, image->nodes[b].line);
    put_field(line_of_node(image, b), N_FAIL, image->nodes[a].line);
    break;
  }

  // A state whose output enters its dictionary suffix's list
  case IMD_BAD_SUFFIX_LOOP: {
    uint32_t count = 0;
    for (uint32_t i = 0; i < image->n_nodes; i++)
      count += image->nodes[i].dict >= 0 && !implicit_out(image, &image->nodes[i]);
    if (!count)
      return IMD_ERR_NO_SITE;
    uint32_t choice = next_random(&seed) % count;
    for (uint32_t i = 0; i < image->n_nodes && a < 0; i++)
      if (image->nodes[i].dict >= 0 && !implicit_out(image, &image->nodes[i]) && choice-- == 0)
        a = (int32_t)i;
    const pattern_t *p = &image->patterns[image->nodes[image->nodes[a].dict].pattern];
    uint32_t last = p->list_first + p->list_lines - 1;
    uint8_t *line = &image->lines[(size_t)last * IMD_LINE_BYTES];
    put_field(line, L_NEXT, last);
    put_field(line, L_NEXTVLD, 1);
    break;
  }

  case IMD_BAD_CONT: {
    for (uint32_t i = 0; i < image->n_patterns && a < 0; i++) {
      const pattern_t *p = &image->patterns[i];
      if (p->n_ids <= IMD_INLINE_IDS)
        continue;
      uint32_t start = (IMD_INLINE_IDS - p->first_id) / IMD_IDS_PER_LINE;
      if (p->list_lines < start + 2)
        continue;
      const uint8_t *first = &image->lines[(size_t)(p->list_first + start) * IMD_LINE_BYTES];
      uint8_t *second = &image->lines[(size_t)(p->list_first + start + 1) * IMD_LINE_BYTES];
      put_field(second, L_CONT, get_field(first, L_CONT));
      a = p->node;
    }
    if (a < 0)
      return IMD_ERR_NO_SITE;
    break;
  }

  // Every list line of a pattern claims 9 to 15 IDs. The pattern has more
  // IDs than a node holds inline, so its own output reads the list.
  case IMD_BAD_LIST_IDS: {
    uint32_t count = 0;
    for (uint32_t i = 0; i < image->n_patterns; i++)
      count += image->patterns[i].list_lines > 0 && image->patterns[i].n_ids > IMD_INLINE_IDS;
    if (!count)
      return IMD_ERR_NO_SITE;
    uint32_t choice = next_random(&seed) % count;
    for (uint32_t i = 0; i < image->n_patterns && a < 0; i++) {
      const pattern_t *p = &image->patterns[i];
      if (p->list_lines == 0 || p->n_ids <= IMD_INLINE_IDS || choice-- != 0)
        continue;
      for (uint32_t k = 0; k < p->list_lines; k++)
        put_field(&image->lines[(size_t)(p->list_first + k) * IMD_LINE_BYTES], L_NIDS,
                  IMD_IDS_PER_LINE + 1 + next_random(&seed) % (15 - IMD_IDS_PER_LINE));
      a = p->node;
    }
    break;
  }

  case IMD_BAD_KIND:
    a = pick_node(image, 2 + next_random(&seed) % 2, &seed, keep_head);
    if (a < 0)
      return IMD_ERR_NO_SITE;
    put_field(line_of_node(image, a), F_KIND, 7);
    break;

  case IMD_BAD_PATH_LOOP: {
    // s_0 of a fails to s_0 of b, and s_0 of b back to the deeper a
    for (uint32_t tries = 0; tries < 64 && extra < 0; tries++) {
      a = pick_node(image, 2 + next_random(&seed) % 4, &seed, keep_path_room);
      if (a < 0)
        return IMD_ERR_NO_SITE;
      uint32_t depth = image->nodes[a].depth;
      b = pick_node(image, 1 + next_random(&seed) % (depth - 1), &seed, keep_path_room);
      if (b < 0 || image->nodes[b].depth >= depth)
        continue;
      uint8_t byte_a = image->nodes[image->nodes[a].kids[0]].byte;
      uint8_t byte_b = image->nodes[image->nodes[b].kids[0]].byte;
      uint32_t start = next_random(&seed) & 255u;
      for (uint32_t i = 0; i < 256 && extra < 0; i++) {
        unsigned byte = (start + i) & 255u;
        if (byte != byte_a && byte != byte_b)
          extra = (int)byte;
      }
    }
    if (extra < 0)
      return IMD_ERR_NO_SITE;
    fail_first_to(line_of_node(image, a), image->nodes[b].line);
    fail_first_to(line_of_node(image, b), image->nodes[a].line);
    break;
  }

  // Every read of the line finds these
  case IMD_BAD_PATH_TAG:
    a = pick_node(image, 2, &seed, keep_path);
    if (a < 0)
      return IMD_ERR_NO_SITE;
    put_field(line_of_node(image, a), IMD_P_SLOT_LSB + IMD_SLOT_BITS * (next_random(&seed) % IMD_PATH_SLOTS),
              3, 6 + next_random(&seed) % 2);
    break;

  case IMD_BAD_PATH_COUNT:
    a = pick_node(image, 2, &seed, keep_path);
    if (a < 0)
      return IMD_ERR_NO_SITE;
    put_field(line_of_node(image, a), IMD_P_N,
              next_random(&seed) % 2 ? 0 : IMD_PATH_STATES + 1 + next_random(&seed) % 27);
    break;

  // The leaf's IDs run past the last slot, every other slot left empty
  case IMD_BAD_PATH_RUN: {
    a = pick_node(image, 2, &seed, keep_leaf_path);
    if (a < 0)
      return IMD_ERR_NO_SITE;
    uint8_t *line = line_of_node(image, a);
    unsigned slot = 1 + next_random(&seed) % 2;
    put_field(line, IMD_P_SLOT_LSB, IMD_SLOT_BITS * IMD_PATH_SLOTS, 0);
    put_field(line, IMD_P_SLOT_LSB + IMD_SLOT_BITS * slot + IMD_S_TAG, slot == 1 ? IMD_TAG_IDS3 : IMD_TAG_IDS2);
    put_field(line, IMD_P_SLOT_LSB + IMD_SLOT_BITS * slot + IMD_S_STATE, get_field(line, IMD_P_N));
    break;
  }

  // s_0 fails through a slot to its own line, to a line past any region, or
  // to the header
  case IMD_BAD_SLOT_DEEPER:
  case IMD_BAD_SLOT_RANGE:
  case IMD_BAD_SLOT_KIND:
    a = pick_node(image, 2, &seed, keep_path_room);
    if (a < 0)
      return IMD_ERR_NO_SITE;
    fail_first_to(line_of_node(image, a), kind == IMD_BAD_SLOT_DEEPER ? image->nodes[a].line
                                          : kind == IMD_BAD_SLOT_RANGE ? IMD_MAX_LINES - 1 : 0);
    extra = first_miss(image, a, &seed);
    break;

  case IMD_BAD_PATH_NEXT: {
    a = pick_node(image, 2, &seed, keep_path);
    while (a >= 0 && get_field(line_of_node(image, a), IMD_P_LEAF))
      a = pick_node(image, image->nodes[a].depth + 1, &seed, keep_path);
    if (a < 0)
      return IMD_ERR_NO_SITE;
    uint8_t *line = line_of_node(image, a);
    put_field(line, IMD_P_NEXT, image->n_lines + next_random(&seed) % 64);
    int len = node_bytes(image, a, trigger);
    for (unsigned i = 0; i < get_field(line, IMD_P_N); i++)
      trigger[len++] = (uint8_t)get_field(line, IMD_P_BYTES_LSB + 8 * i, 8);
    *trigger_len = len;
    return IMD_OK;
  }

  case IMD_BAD_RANGE:
    a = pick_node(image, 2, &seed, keep_parent);
    if (a < 0)
      return IMD_ERR_NO_SITE;
    put_field(line_of_node(image, a), N_CHILD, image->n_lines);
    extra = image->nodes[image->nodes[a].kids[0]].byte;
    break;

  default:
    return IMD_ERR_ARG;
  }

  int len = node_bytes(image, a, trigger);
  if (extra >= 0)
    trigger[len++] = (uint8_t)extra;
  *trigger_len = len;
  return IMD_OK;
}

// A depth-64 bitmap leaf gains a child on the line of another depth-64
// bitmap node, whose depth becomes 65. Every goto from the leaf to its new
// child is one deeper, so only the maximum depth makes the image malformed.
int imd_image_corrupt_deep(imd_image_t *image, uint32_t seed, uint8_t *trigger, int *trigger_len)
{
  if (!image->lines)
    return IMD_ERR_ARG;
  seed = seed * 2654435761u + 1u;

  int32_t a = pick_node(image, IMD_MAX_DEPTH, &seed, keep_bitmap);
  if (a < 0 || image->nodes[a].depth != IMD_MAX_DEPTH || image->nodes[a].n_kids != 0)
    return IMD_ERR_NO_SITE;
  int32_t b = -1;
  for (uint32_t i = 0; i < image->n_nodes && b < 0; i++)
    if ((int32_t)i != a && image->nodes[i].depth == IMD_MAX_DEPTH && keep_bitmap(image, (int32_t)i))
      b = (int32_t)i;
  if (b < 0)
    return IMD_ERR_NO_SITE;

  unsigned byte = next_random(&seed) & 255u;
  uint8_t *line = line_of_node(image, a);
  put_field(line, N_BITMAP + byte, 1, 1);
  put_field(line, N_CHILD, image->nodes[b].line);
  put_field(line_of_node(image, b), F_DEPTH, IMD_MAX_DEPTH + 1);

  int len = node_bytes(image, a, trigger);
  trigger[len++] = (uint8_t)byte;
  *trigger_len = len;
  return IMD_OK;
}

// REFERENCE WALK
typedef struct {
  imd_match_t *matches;
  uint32_t     max;
  uint32_t     count;
} match_sink_t;

static void collect(void *arg, uint32_t rule, uint32_t end)
{
  match_sink_t *sink = (match_sink_t *)arg;
  if (sink->count < sink->max) {
    sink->matches[sink->count].rule = rule;
    sink->matches[sink->count].end = end;
  }
  sink->count++;
}

int imd_image_walk(const imd_image_t *image, uint32_t limit, imd_state_t start,
                   const uint8_t *bytes, int len, int own_lo, int own_hi,
                   imd_match_t *matches, uint32_t max_matches, imd_walk_t *result)
{
  if (!image->lines)
    return IMD_ERR_ARG;
  imd_region_t region = {image->lines, image->n_lines, 0, limit};
  match_sink_t sink = {matches, max_matches, 0};
  imd_walk(&region, start, bytes, len, own_lo, own_hi, collect, &sink, result);
  return IMD_OK;
}

const char *imd_result_text(int code)
{
  switch (code) {
  case IMD_OK:          return "ok";
  case IMD_ERR_ARG:     return "bad argument";
  case IMD_ERR_TOO_BIG: return "image over 8192 lines";
  case IMD_ERR_LIST:    return "match list too long";
  case IMD_ERR_NO_SITE: return "no site for the corruption";
  default:              return "unknown";
  }
}
