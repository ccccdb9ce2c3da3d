#include "imd_walk.h"

#include <string.h>

// BIT FIELDS
uint64_t imd_get_field(const uint8_t *line, unsigned lsb, unsigned width)
{
  uint64_t value = 0;
  for (unsigned i = 0; i < width; i++) {
    unsigned bit = lsb + i;
    value |= (uint64_t)((line[bit >> 3] >> (bit & 7)) & 1u) << i;
  }
  return value;
}

void imd_put_field(uint8_t *line, unsigned lsb, unsigned width, uint64_t value)
{
  for (unsigned i = 0; i < width; i++) {
    unsigned bit = lsb + i;
    if ((value >> i) & 1u)
      line[bit >> 3] |= (uint8_t)(1u << (bit & 7));
    else
      line[bit >> 3] &= (uint8_t)~(1u << (bit & 7));
  }
}

// WALKER
typedef struct {
  const imd_region_t *region;
  imd_walk_t         *result;
  imd_emit_fn         emit;
  void               *arg;
  const uint8_t      *root;
  int                 own_lo;
  int                 own_hi;
} walker_t;

// The current state
typedef struct {
  uint32_t       line;
  const uint8_t *node;
  uint32_t       pos;
  uint32_t       depth;
} cursor_t;

static const uint8_t zero_line[IMD_LINE_BYTES] = {0};

static int bad(walker_t *w)
{
  w->result->malformed = 1;
  return 0;
}

// The region check comes first and makes no read
static const uint8_t *read_line(walker_t *w, uint32_t rel)
{
  const imd_region_t *r = w->region;
  uint32_t abs = r->base + rel;
  if (rel >= r->limit || abs >= IMD_MAX_LINES) {
    bad(w);
    return NULL;
  }
  w->result->reads++;
  return abs < r->mem_lines ? r->mem + (size_t)abs * IMD_LINE_BYTES : zero_line;
}

static unsigned kind_of(const uint8_t *line)
{
  return (unsigned)imd_get_field(line, IMD_F_KIND);
}

static unsigned depth_of(const uint8_t *line)
{
  return (unsigned)imd_get_field(line, IMD_F_DEPTH);
}

static int has_bit(const uint8_t *line, unsigned pos)
{
  return (line[pos >> 3] >> (pos & 7)) & 1;
}

static unsigned rank_below(const uint8_t *node, unsigned byte)
{
  unsigned rank = 0;
  for (unsigned i = 0; i < byte; i++)
    rank += (unsigned)has_bit(node, IMD_N_BITMAP_LSB + i);
  return rank;
}

// PATH NODE FIELDS
static unsigned path_n(const uint8_t *node)
{
  return (unsigned)imd_get_field(node, IMD_P_N);
}

static unsigned path_leaf(const uint8_t *node)
{
  return (unsigned)imd_get_field(node, IMD_P_LEAF);
}

static int path_out(const uint8_t *node, unsigned i)
{
  return has_bit(node, IMD_P_OUT_LSB + i);
}

static unsigned path_byte(const uint8_t *node, unsigned i)
{
  return (unsigned)imd_get_field(node, IMD_P_BYTES_LSB + 8 * i, 8);
}

// Last byte of the string of s_i
static unsigned path_last(const uint8_t *node, unsigned i)
{
  return i > 0 ? path_byte(node, i - 1) : (unsigned)imd_get_field(node, IMD_P_LEAD);
}

static unsigned slot_get(const uint8_t *node, unsigned k, unsigned lsb, unsigned width)
{
  return (unsigned)imd_get_field(node, IMD_P_SLOT_LSB + IMD_SLOT_BITS * k + lsb, width);
}

// Slots a state names, -1 for none
typedef struct {
  int      fail;
  int      list;
  int      ids;
  unsigned n_ids;
} state_slots_t;

// Runs of IDs are skipped past their continuation slots, so this expects a
// line that node_ok has passed
static state_slots_t slots_of(const uint8_t *node, unsigned i)
{
  state_slots_t found = {-1, -1, -1, 0};
  for (unsigned k = 0; k < IMD_PATH_SLOTS; k++) {
    unsigned tag = slot_get(node, k, IMD_S_TAG);
    if (tag == IMD_TAG_EMPTY || slot_get(node, k, IMD_S_STATE) != i)
      continue;
    if (tag == IMD_TAG_FAIL)
      found.fail = (int)k;
    else if (tag == IMD_TAG_LIST)
      found.list = (int)k;
    else {
      found.ids = (int)k;
      found.n_ids = tag - IMD_TAG_IDS1 + 1;
      k += found.n_ids - 1;
    }
  }
  return found;
}

// Whole-line checks of a node on arrival
static int node_ok(walker_t *w, const uint8_t *node)
{
  unsigned kind = kind_of(node);
  if (kind == IMD_KIND_BITMAP)
    return depth_of(node) <= IMD_MAX_DEPTH ? 1 : bad(w);
  if (kind != IMD_KIND_PATH)
    return bad(w);
  unsigned n = path_n(node);
  unsigned leaf = path_leaf(node);
  if (n < 1 || n > IMD_PATH_STATES || depth_of(node) + n > IMD_MAX_DEPTH)
    return bad(w);

  // slots
  unsigned covered = 0;
  uint64_t seen[3] = {0, 0, 0};
  for (unsigned k = 0; k < IMD_PATH_SLOTS; k++) {
    unsigned tag = slot_get(node, k, IMD_S_TAG);
    if (covered) {
      covered--;
      if (tag != IMD_TAG_EMPTY)
        return bad(w);
      continue;
    }
    if (tag == IMD_TAG_EMPTY)
      continue;
    if (tag > IMD_TAG_IDS3)
      return bad(w);
    unsigned state = slot_get(node, k, IMD_S_STATE);
    if (state > n || (state == n && !leaf))
      return bad(w);
    unsigned group = tag < IMD_TAG_IDS1 ? tag - 1 : 2;
    if ((seen[group] >> state) & 1u)
      return bad(w);
    seen[group] |= 1ull << state;
    if (tag != IMD_TAG_FAIL && !path_out(node, state))
      return bad(w);
    if (tag >= IMD_TAG_IDS1) {
      covered = tag - IMD_TAG_IDS1;
      if (k + covered >= IMD_PATH_SLOTS)
        return bad(w);
    }
  }
  return 1;
}

// OUTPUTS
static void emit(walker_t *w, uint32_t rule, uint32_t end)
{
  w->result->n_matches++;
  if (w->emit)
    w->emit(w->arg, rule, end);
}

static void walk_list(walker_t *w, uint32_t line, unsigned state_depth, uint32_t end)
{
  const uint8_t *previous = NULL;
  for (unsigned count = 0;; count++) {
    if (count == IMD_MAX_LIST) {
      bad(w);
      return;
    }
    const uint8_t *data = read_line(w, line);
    if (!data)
      return;
    unsigned depth = depth_of(data);
    int wrong = kind_of(data) != IMD_KIND_LIST;
    if (!previous)
      wrong |= depth > state_depth;
    else if (imd_get_field(previous, IMD_L_CONT) > 0)
      wrong |= depth != depth_of(previous) ||
               imd_get_field(data, IMD_L_CONT) + 1 != imd_get_field(previous, IMD_L_CONT);
    else
      wrong |= depth >= depth_of(previous);
    unsigned n_ids = (unsigned)imd_get_field(data, IMD_L_NIDS);
    if (wrong || n_ids > IMD_IDS_PER_LINE) {
      bad(w);
      return;
    }

    for (unsigned i = 0; i < n_ids; i++)
      emit(w, (uint32_t)imd_get_field(data, IMD_F_IDS_LSB + 20 * i, 20), end);

    if (!imd_get_field(data, IMD_L_NEXTVLD))
      return;
    line = (uint32_t)imd_get_field(data, IMD_L_NEXT);
    previous = data;
  }
}

static void output(walker_t *w, const cursor_t *c, int index)
{
  if (index < w->own_lo || index >= w->own_hi)
    return;
  const uint8_t *node = c->node;
  unsigned depth = c->depth;
  if (kind_of(node) == IMD_KIND_PATH) {
    if (!path_out(node, c->pos))
      return;
    state_slots_t slots = slots_of(node, c->pos);
    if (slots.ids >= 0 || slots.list >= 0) {
      for (unsigned i = 0; slots.ids >= 0 && i < slots.n_ids; i++)
        emit(w, slot_get(node, (unsigned)slots.ids + i, IMD_S_VALUE), (uint32_t)index);
      if (slots.list >= 0)
        walk_list(w, slot_get(node, (unsigned)slots.list, IMD_S_LINE), c->depth, (uint32_t)index);
      return;
    }

    // implicit output, read from the depth-1 node of the last byte
    unsigned last = path_last(node, c->pos);
    if (!has_bit(w->root, IMD_N_BITMAP_LSB + last)) {
      bad(w);
      return;
    }
    node = read_line(w, (uint32_t)imd_get_field(w->root, IMD_N_CHILD) + rank_below(w->root, last));
    if (!node)
      return;
    if (kind_of(node) != IMD_KIND_BITMAP || depth_of(node) != 1 || !imd_get_field(node, IMD_N_OUT)) {
      bad(w);
      return;
    }
    depth = 1;
  }

  if (!imd_get_field(node, IMD_N_OUT))
    return;
  unsigned n_inline = (unsigned)imd_get_field(node, IMD_N_NINLINE);
  if (n_inline > IMD_INLINE_IDS) {
    bad(w);
    return;
  }
  for (unsigned i = 0; i < n_inline; i++)
    emit(w, (uint32_t)imd_get_field(node, IMD_F_IDS_LSB + 20 * i, 20), (uint32_t)index);
  if (imd_get_field(node, IMD_N_LISTVLD))
    walk_list(w, (uint32_t)imd_get_field(node, IMD_N_LIST), depth, (uint32_t)index);
}

// TRANSITIONS
static void go_root(walker_t *w, cursor_t *c)
{
  c->line = IMD_ROOT_LINE;
  c->node = w->root;
  c->pos = 0;
  c->depth = 0;
}

// A goto, or the goto of the last chain state, reads the line one deeper
static int go_down(walker_t *w, cursor_t *c, uint32_t line, int index)
{
  const uint8_t *node = read_line(w, line);
  if (!node || !node_ok(w, node))
    return 0;
  if (depth_of(node) != c->depth + 1)
    return bad(w);
  c->line = line;
  c->node = node;
  c->pos = 0;
  c->depth = c->depth + 1;
  if (c->depth > w->result->deepest)
    w->result->deepest = c->depth;
  output(w, c, index);
  return !w->result->malformed;
}

// A failure target must be strictly shallower. Only a bitmap node's failure
// to the root goes without a read.
static int go_fail(walker_t *w, cursor_t *c, uint32_t line, int cached_root)
{
  if (line == IMD_ROOT_LINE && cached_root) {
    go_root(w, c);
    return 1;
  }
  w->result->failure_reads++;
  const uint8_t *node = read_line(w, line);
  if (!node || !node_ok(w, node))
    return 0;
  if (depth_of(node) >= c->depth || (depth_of(node) == 0 && line != IMD_ROOT_LINE))
    return bad(w);
  c->line = line;
  c->node = line == IMD_ROOT_LINE ? w->root : node;
  c->pos = 0;
  c->depth = depth_of(node);
  return 1;
}

// Consume byte, the stream index of which is index
static int step(walker_t *w, cursor_t *c, unsigned byte, int index)
{
  for (;;) {
    const uint8_t *node = c->node;

    // root, on the cached line
    if (c->line == IMD_ROOT_LINE) {
      if (!has_bit(w->root, IMD_N_BITMAP_LSB + byte))
        return 1;
      uint32_t child = (uint32_t)imd_get_field(w->root, IMD_N_CHILD) + rank_below(w->root, byte);
      return go_down(w, c, child, index);
    }

    // bitmap node
    if (kind_of(node) == IMD_KIND_BITMAP) {
      if (has_bit(node, IMD_N_BITMAP_LSB + byte)) {
        uint32_t child = (uint32_t)imd_get_field(node, IMD_N_CHILD) + rank_below(node, byte);
        return go_down(w, c, child, index);
      }
      if (c->depth >= IMD_MAX_DEPTH - 1)
        w->result->deep_misses++;
      if (!go_fail(w, c, (uint32_t)imd_get_field(node, IMD_N_FAIL), 1))
        return 0;
      continue;
    }

    // path node, chained compare; the leaf s_n matches no byte
    unsigned i = c->pos;
    unsigned n = path_n(node);
    if (i < n && path_byte(node, i) == byte) {
      w->result->path_bytes++;
      if (i + 1 < n || path_leaf(node)) {
        c->pos = i + 1;
        c->depth++;
        if (c->depth > w->result->deepest)
          w->result->deepest = c->depth;
        output(w, c, index);
        return !w->result->malformed;
      }
      return go_down(w, c, (uint32_t)imd_get_field(node, IMD_P_NEXT), index);
    }

    // chain mismatch, the same byte again at the failure target
    if (c->depth >= IMD_MAX_DEPTH - 1)
      w->result->deep_misses++;
    state_slots_t slots = slots_of(node, i);
    if (slots.fail >= 0) {
      if (!go_fail(w, c, slot_get(node, (unsigned)slots.fail, IMD_S_LINE), 1))
        return 0;
    } else if (imd_get_field(node, IMD_P_FDEPTH1)) {
      unsigned last = path_last(node, i);
      if (has_bit(w->root, IMD_N_BITMAP_LSB + last)) {
        uint32_t target = (uint32_t)imd_get_field(w->root, IMD_N_CHILD) + rank_below(w->root, last);
        if (!go_fail(w, c, target, 0))
          return 0;
      } else {
        go_root(w, c);
      }
    } else {
      go_root(w, c);
    }
  }
}

void imd_walk(const imd_region_t *region, imd_state_t start, const uint8_t *bytes, int len,
              int own_lo, int own_hi, imd_emit_fn emit_fn, void *arg, imd_walk_t *result)
{
  memset(result, 0, sizeof(*result));
  walker_t w = {region, result, emit_fn, arg, NULL, own_lo, own_hi};

  // piece start, root first
  w.root = read_line(&w, IMD_ROOT_LINE);
  if (!w.root)
    return;
  if (kind_of(w.root) != IMD_KIND_BITMAP || depth_of(w.root) != 0) {
    bad(&w);
    return;
  }
  cursor_t c;
  go_root(&w, &c);
  if (start.line != IMD_ROOT_LINE) {
    const uint8_t *node = read_line(&w, start.line);
    if (!node || !node_ok(&w, node))
      return;
    unsigned positions = kind_of(node) == IMD_KIND_PATH ? path_n(node) + path_leaf(node) : 1;
    if (start.pos >= positions || depth_of(node) == 0) {
      bad(&w);
      return;
    }
    c.line = start.line;
    c.node = node;
    c.pos = start.pos;
    c.depth = depth_of(node) + start.pos;
  }

  for (int j = 0; j < len; j++) {
    uint32_t before = result->reads;
    int ok = step(&w, &c, bytes[j], j);
    if (result->reads - before > result->byte_reads_max)
      result->byte_reads_max = result->reads - before;
    if (!ok)
      return;
  }

  result->final_state.line = c.line;
  result->final_state.pos = c.pos;
  result->final_state.depth = c.depth;
}
