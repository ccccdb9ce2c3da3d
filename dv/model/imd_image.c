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
  uint32_t   n_lines;
  uint8_t   *lines;
  int32_t   *node_of_line;
  int32_t   *order;      // breadth-first node order
};

// BIT FIELDS
static void put_field(uint8_t *line, unsigned lsb, unsigned width, uint64_t value)
{
  for (unsigned i = 0; i < width; i++) {
    unsigned bit = lsb + i;
    if ((value >> i) & 1u)
      line[bit >> 3] |= (uint8_t)(1u << (bit & 7));
    else
      line[bit >> 3] &= (uint8_t)~(1u << (bit & 7));
  }
}

static uint64_t get_field(const uint8_t *line, unsigned lsb, unsigned width)
{
  uint64_t value = 0;
  for (unsigned i = 0; i < width; i++) {
    unsigned bit = lsb + i;
    value |= (uint64_t)((line[bit >> 3] >> (bit & 7)) & 1u) << i;
  }
  return value;
}

// Field positions of bitmap_node_t, list_line_t and header_line_t
#define F_KIND      0, 4
#define F_DEPTH     4, 7
#define N_OUT       11, 1
#define N_NINLINE   12, 4
#define N_CHILD     16, 13
#define N_FAIL      32, 13
#define N_LIST      48, 13
#define N_LISTVLD   63, 1
#define F_IDS_LSB   64
#define N_BITMAP    256
#define L_NIDS      12, 4
#define L_NEXT      16, 13
#define L_NEXTVLD   31, 1
#define L_CONT      32, 6
#define H_MAGIC     8, 32
#define H_VERSION   40, 8
#define H_NLINES    56, 16
#define H_NPATTERNS 88, 32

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
  free(image);
}

int imd_image_add(imd_image_t *image, const uint8_t *bytes, int len, uint32_t rule)
{
  if (image->built || len < 1 || len > IMD_MAX_DEPTH || rule >= (1u << 20))
    return IMD_ERR_ARG;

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
static uint32_t list_start_for_node(const imd_image_t *image, int32_t node)
{
  const node_t *n = &image->nodes[node];
  if (n->pattern >= 0) {
    const pattern_t *p = &image->patterns[n->pattern];
    if (p->n_ids > IMD_INLINE_IDS)
      return p->list_first + (IMD_INLINE_IDS - p->first_id) / IMD_IDS_PER_LINE;
  }
  if (n->dict >= 0)
    return image->patterns[image->nodes[n->dict].pattern].list_first;
  return 0;
}

static void encode_node(imd_image_t *image, int32_t node)
{
  const node_t *n = &image->nodes[node];
  uint8_t *line = &image->lines[(size_t)n->line * IMD_LINE_BYTES];

  put_field(line, F_KIND, IMD_KIND_BITMAP);
  put_field(line, F_DEPTH, n->depth);
  put_field(line, N_OUT, (n->pattern >= 0 || n->dict >= 0) ? 1 : 0);
  put_field(line, N_CHILD, n->n_kids ? image->nodes[n->kids[0]].line : 0);
  put_field(line, N_FAIL, node == 0 ? IMD_ROOT_LINE : image->nodes[n->fail].line);

  if (n->pattern >= 0) {
    const pattern_t *p = &image->patterns[n->pattern];
    uint32_t n_inline = p->n_ids < IMD_INLINE_IDS ? p->n_ids : IMD_INLINE_IDS;
    put_field(line, N_NINLINE, n_inline);
    for (uint32_t i = 0; i < n_inline; i++)
      put_field(line, F_IDS_LSB + 20 * i, 20, p->ids[i]);
  }

  uint32_t list = list_start_for_node(image, node);
  if (list) {
    put_field(line, N_LIST, list);
    put_field(line, N_LISTVLD, 1);
  }

  for (unsigned byte = 0; byte < 256; byte++)
    if (has_child(n, byte))
      put_field(line, N_BITMAP + byte, 1, 1);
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

int imd_image_build(imd_image_t *image)
{
  if (image->built)
    return IMD_ERR_ARG;
  image->built = 1;

  // breadth-first order, failure and dictionary-suffix links
  image->order = (int32_t *)malloc(image->n_nodes * sizeof(int32_t));
  uint32_t head = 0, tail = 0;
  image->order[tail++] = 0;
  while (head < tail) {
    int32_t u = image->order[head++];
    node_t *un = &image->nodes[u];
    un->line = head;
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

  // Every dictionary-suffix target holds all of its IDs in list lines,
  // inline copies included, because a suffix link enters the list and
  // never reads the target's node. Other patterns list only the IDs
  // past the inline ones.
  for (uint32_t i = 0; i < image->n_nodes; i++)
    if (image->nodes[i].dict >= 0)
      image->patterns[image->nodes[image->nodes[i].dict].pattern].target = 1;

  uint32_t next_line = image->n_nodes + 1;
  int result = IMD_OK;
  for (uint32_t i = 0; i < image->n_patterns; i++) {
    pattern_t *p = &image->patterns[i];
    p->first_id = p->target ? 0 : IMD_INLINE_IDS;
    if (p->n_ids > p->first_id) {
      p->list_lines = (p->n_ids - p->first_id + IMD_IDS_PER_LINE - 1) / IMD_IDS_PER_LINE;
      p->list_first = next_line;
      next_line += p->list_lines;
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
      if (p->n_ids > IMD_INLINE_IDS)
        own = p->list_lines - (IMD_INLINE_IDS - p->first_id) / IMD_IDS_PER_LINE;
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
    image->node_of_line[image->nodes[i].line] = (int32_t)i;
    encode_node(image, (int32_t)i);
  }
  for (uint32_t i = 0; i < image->n_patterns; i++)
    encode_list(image, &image->patterns[i]);
  return IMD_OK;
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
int imd_image_state(const imd_image_t *image, uint32_t start_line,
                    const uint8_t *bytes, int len, imd_state_t *state)
{
  if (!image->lines || start_line >= image->n_lines || image->node_of_line[start_line] < 0)
    return IMD_ERR_ARG;

  int32_t s = image->node_of_line[start_line];
  for (int i = 0; i < len; i++) {
    while (s != 0 && !has_child(&image->nodes[s], bytes[i]))
      s = image->nodes[s].fail;
    int32_t next = child_of(image, s, bytes[i]);
    if (next >= 0)
      s = next;
  }
  state->line = image->nodes[s].line;
  state->depth = image->nodes[s].depth;
  return IMD_OK;
}

int imd_image_path(const imd_image_t *image, uint32_t line, uint8_t *bytes)
{
  if (!image->lines || line >= image->n_lines || image->node_of_line[line] < 0)
    return -1;
  int32_t s = image->node_of_line[line];
  int len = (int)image->nodes[s].depth;
  for (int i = len - 1; i >= 0; i--) {
    bytes[i] = image->nodes[s].byte;
    s = image->nodes[s].parent;
  }
  return len;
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

static int keep_missing(const imd_image_t *image, int32_t node)
{
  return image->nodes[node].n_kids < 256;
}

static int keep_parent(const imd_image_t *image, int32_t node)
{
  return image->nodes[node].n_kids > 0;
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

int imd_image_corrupt(imd_image_t *image, int kind, uint32_t seed,
                      uint8_t *trigger, int *trigger_len)
{
  if (!image->lines)
    return IMD_ERR_ARG;
  seed = seed * 2654435761u + 1u;

  int32_t a = -1;
  int32_t b = -1;
  int extra = -1;

  switch (kind) {
  case IMD_BAD_FAIL_DEEPER: {
    a = pick_node(image, 2, &seed, keep_missing);
    if (a < 0)
      return IMD_ERR_NO_SITE;
    b = pick_node(image, image->nodes[a].depth, &seed, NULL);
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
      b = pick_node(image, depth > 2 ? 2 + next_random(&seed) % (depth - 2) : 1, &seed, NULL);
      if (b >= 0 && image->nodes[b].depth < image->nodes[a].depth)
        extra = missing_byte(&image->nodes[a], &image->nodes[b], &seed);
    }
    if (extra < 0)
      return IMD_ERR_NO_SITE;
    put_field(line_of_node(image, a), N_FAIL, image->nodes[b].line);
    put_field(line_of_node(image, b), N_FAIL, image->nodes[a].line);
    break;
  }

  case IMD_BAD_SUFFIX_LOOP: {
    uint32_t count = 0;
    for (uint32_t i = 0; i < image->n_patterns; i++)
      count += image->patterns[i].target;
    if (!count)
      return IMD_ERR_NO_SITE;
    uint32_t choice = next_random(&seed) % count;
    const pattern_t *p = NULL;
    for (uint32_t i = 0; i < image->n_patterns; i++)
      if (image->patterns[i].target && choice-- == 0)
        p = &image->patterns[i];
    uint32_t last = p->list_first + p->list_lines - 1;
    uint8_t *line = &image->lines[(size_t)last * IMD_LINE_BYTES];
    put_field(line, L_NEXT, last);
    put_field(line, L_NEXTVLD, 1);
    for (uint32_t i = 0; i < image->n_nodes && a < 0; i++)
      if (image->nodes[i].dict == p->node)
        a = (int32_t)i;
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

  case IMD_BAD_KIND:
    a = pick_node(image, 2 + next_random(&seed) % 2, &seed, NULL);
    if (a < 0)
      return IMD_ERR_NO_SITE;
    put_field(line_of_node(image, a), F_KIND, 7);
    break;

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

  int len = imd_image_path(image, image->nodes[a].line, trigger);
  if (extra >= 0)
    trigger[len++] = (uint8_t)extra;
  *trigger_len = len;
  return IMD_OK;
}

// REFERENCE WALK
typedef struct {
  const imd_image_t *image;
  uint32_t           limit;
  imd_walk_t        *result;
  imd_match_t       *matches;
  uint32_t           max_matches;
} walker_t;

static const uint8_t zero_line[IMD_LINE_BYTES] = {0};

static const uint8_t *walk_read(walker_t *w, uint32_t line)
{
  if (line >= w->limit || line >= IMD_MAX_LINES) {
    w->result->malformed = 1;
    return NULL;
  }
  w->result->reads++;
  const uint8_t *data = imd_image_line(w->image, line);
  return data ? data : zero_line;
}

static const uint8_t *walk_node(walker_t *w, uint32_t line)
{
  const uint8_t *data = walk_read(w, line);
  if (data && get_field(data, F_KIND) != IMD_KIND_BITMAP) {
    w->result->malformed = 1;
    return NULL;
  }
  return data;
}

static void emit(walker_t *w, uint32_t rule, uint32_t end)
{
  if (w->result->n_matches < w->max_matches) {
    w->matches[w->result->n_matches].rule = rule;
    w->matches[w->result->n_matches].end = end;
  }
  w->result->n_matches++;
}

static void walk_output(walker_t *w, const uint8_t *node, uint32_t end)
{
  uint32_t n_inline = (uint32_t)get_field(node, N_NINLINE);
  for (uint32_t i = 0; i < n_inline && i < IMD_INLINE_IDS; i++)
    emit(w, (uint32_t)get_field(node, F_IDS_LSB + 20 * i, 20), end);
  if (!get_field(node, N_LISTVLD))
    return;

  uint32_t line = (uint32_t)get_field(node, N_LIST);
  uint64_t depth_limit = get_field(node, F_DEPTH);
  const uint8_t *previous = NULL;
  for (uint32_t count = 0;; count++) {
    if (count == IMD_MAX_LIST) {
      w->result->malformed = 1;
      return;
    }
    const uint8_t *data = walk_read(w, line);
    if (!data)
      return;
    uint64_t depth = get_field(data, F_DEPTH);
    int bad = get_field(data, F_KIND) != IMD_KIND_LIST;
    if (!previous)
      bad |= depth > depth_limit;
    else if (get_field(previous, L_CONT) > 0)
      bad |= depth != get_field(previous, F_DEPTH) ||
             get_field(data, L_CONT) + 1 != get_field(previous, L_CONT);
    else
      bad |= depth >= get_field(previous, F_DEPTH);
    if (bad) {
      w->result->malformed = 1;
      return;
    }

    uint32_t n_ids = (uint32_t)get_field(data, L_NIDS);
    for (uint32_t i = 0; i < n_ids && i < IMD_IDS_PER_LINE; i++)
      emit(w, (uint32_t)get_field(data, F_IDS_LSB + 20 * i, 20), end);

    if (!get_field(data, L_NEXTVLD))
      return;
    line = (uint32_t)get_field(data, L_NEXT);
    previous = data;
  }
}

int imd_image_walk(const imd_image_t *image, uint32_t limit, imd_state_t start,
                   const uint8_t *bytes, int len, int own_lo, int own_hi,
                   imd_match_t *matches, uint32_t max_matches, imd_walk_t *result)
{
  if (!image->lines)
    return IMD_ERR_ARG;
  memset(result, 0, sizeof(*result));
  walker_t w = {image, limit, result, matches, max_matches};

  // piece start
  const uint8_t *root = walk_node(&w, IMD_ROOT_LINE);
  if (!root || get_field(root, F_DEPTH) != 0) {
    result->malformed = 1;
    return IMD_OK;
  }
  uint32_t line = IMD_ROOT_LINE;
  const uint8_t *node = root;
  if (start.line != IMD_ROOT_LINE) {
    node = walk_node(&w, start.line);
    if (!node)
      return IMD_OK;
    line = start.line;
  }

  // bytes
  for (int j = 0; j < len; j++) {
    unsigned byte = bytes[j];
    for (;;) {
      if (get_field(node, N_BITMAP + byte, 1)) {
        uint64_t bitmap[4];
        for (unsigned word = 0; word < 4; word++)
          bitmap[word] = get_field(node, N_BITMAP + 64 * word, 64);
        uint32_t next = (uint32_t)get_field(node, N_CHILD) + rank_of(bitmap, byte);
        uint64_t expected = get_field(node, F_DEPTH) + 1;
        const uint8_t *child = walk_node(&w, next);
        if (!child)
          return IMD_OK;
        if (get_field(child, F_DEPTH) != expected) {
          result->malformed = 1;
          return IMD_OK;
        }
        node = child;
        line = next;
        if (expected > result->deepest)
          result->deepest = (uint32_t)expected;
        if (get_field(node, N_OUT) && j >= own_lo && j < own_hi) {
          walk_output(&w, node, (uint32_t)j);
          if (result->malformed)
            return IMD_OK;
        }
        break;
      }
      if (line == IMD_ROOT_LINE)
        break;
      if (get_field(node, F_DEPTH) >= IMD_MAX_DEPTH - 1)
        result->deep_misses++;
      uint32_t fail = (uint32_t)get_field(node, N_FAIL);
      if (fail == IMD_ROOT_LINE) {
        node = root;
        line = IMD_ROOT_LINE;
        continue;
      }
      uint64_t failed_depth = get_field(node, F_DEPTH);
      result->failure_reads++;
      const uint8_t *target = walk_node(&w, fail);
      if (!target)
        return IMD_OK;
      if (get_field(target, F_DEPTH) >= failed_depth) {
        result->malformed = 1;
        return IMD_OK;
      }
      node = target;
      line = fail;
    }
  }

  result->final_state.line = line;
  result->final_state.depth = (uint32_t)get_field(node, F_DEPTH);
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
