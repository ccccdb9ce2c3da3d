#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "svdpi.h"
#include "imd_image.h"
#include "imd_model.h"
#include "imd_naive.h"

#ifdef __cplusplus
extern "C" {
#endif

#define MAX_SETS 64
#define STAGE_BYTES 16384
#define HISTORY_BYTES 63

// PATTERN SETS
typedef struct {
  imd_image_t *image;
  imd_naive_t *naive;
} pattern_set_t;

static pattern_set_t sets[MAX_SETS];
static int n_sets;
static int set_of_slot[IMD_MAX_TENANTS][2];

// SEGMENT STATE
static uint8_t stage[STAGE_BYTES];
static uint8_t history[IMD_MAX_FLOWS][HISTORY_BYTES];
static int history_len[IMD_MAX_FLOWS];
static const imd_outcome_t *outcome;
static uint32_t *naive_rules;
static uint32_t *naive_ends;
static int naive_count;
static int naive_cap;
static int naive_mismatch;

// STAGING
void imd_ref_stage(int index, int value) {
  if (index >= 0 && index < STAGE_BYTES) stage[index] = (uint8_t)value;
}

int imd_ref_stage_get(int index) { return index >= 0 && index < STAGE_BYTES ? stage[index] : 0; }

// PATTERN SETS
int imd_ref_set_new(void) {
  if (n_sets == MAX_SETS) return -1;
  sets[n_sets].image = imd_image_new();
  sets[n_sets].naive = imd_naive_new();
  return n_sets++;
}

int imd_ref_set_paths(int set, int on) { return imd_image_set_paths(sets[set].image, on); }

int imd_ref_set_inline(int set, int on) { return imd_image_set_inline(sets[set].image, on); }

int imd_ref_set_add(int set, int len, int rule) {
  int r = imd_image_add(sets[set].image, stage, len, (uint32_t)rule);
  if (r != IMD_OK) return r;
  return imd_naive_add(sets[set].naive, stage, len, (uint32_t)rule) ? -1 : 0;
}

// Random patterns over the first alphabet letters of 'a'
int imd_ref_set_random(int set, int count, int min_len, int max_len, int alphabet, int first_rule,
                       int seed) {
  uint32_t state = (uint32_t)seed * 2654435761u + 12345u;
  for (int i = 0; i < count; i++) {
    state = state * 1103515245u + 12345u;
    int len = min_len + (int)((state >> 8) % (uint32_t)(max_len - min_len + 1));
    for (int j = 0; j < len; j++) {
      state = state * 1103515245u + 12345u;
      stage[j] = (uint8_t)('a' + (state >> 16) % (uint32_t)alphabet);
    }
    int r = imd_ref_set_add(set, len, first_rule + i);
    if (r) return r;
  }
  return 0;
}

int imd_ref_set_count(int set, int what) { return (int)imd_image_count(sets[set].image, what); }

// Lines of a set's image, which a corruption may lengthen
int imd_ref_set_lines(int set) { return (int)imd_image_lines(sets[set].image); }

int imd_ref_set_build(int set) {
  int r = imd_image_build(sets[set].image);
  if (r != IMD_OK) {
    printf("image build failed: %s\n", imd_result_text(r));
    return -1;
  }
  return (int)imd_image_lines(sets[set].image);
}

// The trigger string is left in the stage.
int imd_ref_set_corrupt(int set, int kind, int seed) {
  int len = 0;
  int r = imd_image_corrupt(sets[set].image, kind, (uint32_t)seed, stage, &len);
  if (r != IMD_OK) {
    printf("image corruption failed: %s\n", imd_result_text(r));
    return -1;
  }
  return len;
}

void imd_ref_set_place(int set, long long addr) {
  uint32_t lines = imd_image_lines(sets[set].image);
  for (uint32_t i = 0; i < lines; i++)
    imd_host_write_bytes((uint64_t)addr + (uint64_t)i * IMD_LINE_BYTES, imd_image_line(sets[set].image, i),
                         IMD_LINE_BYTES);
}

// MODEL
void imd_ref_init(int tenants, int flows, int records, int rm_lines, int seg_limit) {
  imd_model_init(tenants, flows, records, rm_lines, seg_limit);
  memset(history_len, 0, sizeof(history_len));
  memset(set_of_slot, 0xff, sizeof(set_of_slot));
}

int imd_ref_load(int tenant, int slot, int set, long long host_addr, int base, int limit, int dma_err) {
  int r = imd_model_load(tenant, slot, (uint64_t)host_addr, base, limit, dma_err);
  if (r == IMD_CMD_OK) set_of_slot[tenant][slot] = set;
  return r;
}

int imd_ref_attach(int tenant, int slot, int src_tenant, int src_slot) {
  int r = imd_model_attach(tenant, slot, src_tenant, src_slot);
  if (r == IMD_CMD_OK) set_of_slot[tenant][slot] = set_of_slot[src_tenant][src_slot];
  return r;
}

static int cmp_match(uint32_t rule_a, uint32_t off_a, uint32_t rule_b, uint32_t off_b) {
  if (off_a != off_b) return off_a < off_b ? -1 : 1;
  if (rule_a != rule_b) return rule_a < rule_b ? -1 : 1;
  return 0;
}

static int cmp_report(const void *a, const void *b) {
  const imd_report_t *x = (const imd_report_t *)a;
  const imd_report_t *y = (const imd_report_t *)b;
  return cmp_match(x->rule, x->offset, y->rule, y->offset);
}

// Naive matches of one pattern set whose end lies in [own_lo, own_hi) of
// the segment, with hist bytes of the flow before it
static int naive_add(int set, int flow, int hist, const uint8_t *data, int len, int own_lo, int own_hi) {
  if (set < 0) {
    printf("naive check: no pattern set for tenant %d\n", outcome->tenant);
    return -1;
  }
  uint8_t *text = (uint8_t *)malloc((size_t)(hist + len));
  memcpy(text, history[flow] + history_len[flow] - hist, (size_t)hist);
  memcpy(text + hist, data, (size_t)len);
  uint32_t room = (uint32_t)(naive_cap - naive_count);
  uint32_t total = imd_naive_scan(sets[set].naive, text, hist + len, hist + own_lo, hist + own_hi,
                                  naive_rules + naive_count, naive_ends + naive_count, room);

  // table full, grow it and scan again
  if (total > room) {
    naive_cap = naive_count + (int)total;
    naive_rules = (uint32_t *)realloc(naive_rules, sizeof(uint32_t) * (size_t)naive_cap);
    naive_ends = (uint32_t *)realloc(naive_ends, sizeof(uint32_t) * (size_t)naive_cap);
    imd_naive_scan(sets[set].naive, text, hist + len, hist + own_lo, hist + own_hi, naive_rules + naive_count,
                   naive_ends + naive_count, total);
  }
  free(text);
  for (uint32_t i = 0; i < total; i++)
    naive_ends[naive_count + i] = outcome->seg_off + (naive_ends[naive_count + i] - (uint32_t)hist);
  naive_count += (int)total;
  return 0;
}

static int cmp_pair(const void *a, const void *b) {
  const uint32_t *x = (const uint32_t *)a;
  const uint32_t *y = (const uint32_t *)b;
  return cmp_match(x[0], x[1], y[0], y[1]);
}

// Compare the model's reports with the naive matcher over the flow's bytes
// since its last open or gap. A migrating segment is matched on the old
// set with the flow's history up to end offset 63, and on the new set from
// its first byte after that.
static void naive_check(int flow, const uint8_t *data, int len) {
  const imd_outcome_t *o = outcome;
  int hist = history_len[flow];
  int err;
  naive_count = 0;
  naive_mismatch = 0;
  if (o->old_vld) {
    int split = len < HISTORY_BYTES ? len : HISTORY_BYTES;
    err = naive_add(set_of_slot[o->tenant][o->old_slot], flow, hist, data, len, 0, split);
    if (!err) err = naive_add(set_of_slot[o->tenant][o->slot], flow, 0, data, len, split, len);
  } else {
    err = naive_add(set_of_slot[o->tenant][o->slot], flow, hist, data, len, 0, len);
  }
  if (err) {
    naive_mismatch = 1;
    return;
  }
  if (o->old_vld) {
    uint32_t *pairs = (uint32_t *)malloc(sizeof(uint32_t) * 2 * (size_t)(naive_count + 1));
    for (int i = 0; i < naive_count; i++) {
      pairs[2 * i] = naive_rules[i];
      pairs[2 * i + 1] = naive_ends[i];
    }
    qsort(pairs, (size_t)naive_count, 2 * sizeof(uint32_t), cmp_pair);
    for (int i = 0; i < naive_count; i++) {
      naive_rules[i] = pairs[2 * i];
      naive_ends[i] = pairs[2 * i + 1];
    }
    free(pairs);
  }

  qsort(o->reports, (size_t)o->n_reports, sizeof(imd_report_t), cmp_report);
  int i = 0;
  int j = 0;
  while (i < o->n_reports || j < naive_count) {
    int c = i == o->n_reports ? 1
            : j == naive_count
                ? -1
                : cmp_match(o->reports[i].rule, o->reports[i].offset, naive_rules[j], naive_ends[j]);
    if (c == 0) {
      i++;
      j++;
      continue;
    }
    if (naive_mismatch++ < 8) {
      if (c < 0)
        printf("naive check: model reports rule %u at offset %u, naive matcher does not (tenant %d flow %d seq %d)\n",
               o->reports[i].rule, o->reports[i].offset, o->tenant, flow, o->seq);
      else
        printf("naive check: naive matcher reports rule %u at offset %u, model does not (tenant %d flow %d seq %d)\n",
               naive_rules[j], naive_ends[j], o->tenant, flow, o->seq);
    }
    if (c < 0)
      i++;
    else
      j++;
  }
}

static void history_push(int flow, const uint8_t *data, int len) {
  int hist = history_len[flow];
  uint8_t text[HISTORY_BYTES];
  int keep = hist + len > HISTORY_BYTES ? HISTORY_BYTES : hist + len;
  for (int k = 0; k < keep; k++) {
    int pos = hist + len - keep + k;
    text[k] = pos < hist ? history[flow][pos] : data[pos - hist];
  }
  memcpy(history[flow], text, (size_t)keep);
  history_len[flow] = keep;
}

int imd_ref_segment(int tenant, int flow, int open, int close, int len, int keep_beat,
                    int nobuf_beat) {
  outcome = imd_model_segment(tenant, flow, open, close, stage, len, keep_beat, nobuf_beat);
  naive_count = 0;
  naive_mismatch = 0;
  if (outcome->gap_made) history_len[flow] = 0;
  if (!outcome->rec_vld || outcome->status != IMD_ST_OK) return outcome->rec_vld;
  if (open || (outcome->flags & IMD_FLAG_GAP)) history_len[flow] = 0;
  if (len > 0 && outcome->exact) naive_check(flow, stage, len);
  history_push(flow, stage, len);
  return 1;
}

// The segment just given to imd_ref_segment, scanned from the root
int imd_ref_rescan_root(int len) {
  if (len != outcome->len) return -1;
  outcome = imd_model_rescan_root(stage);
  return outcome->exact ? outcome->n_reports : -1;
}

void imd_ref_outcome(int *seq, int *status, int *flags, int *unrec, int *exact, int *slot, int *slot_vld,
                     int *old_slot, int *old_vld, int *seg_off, int *instance, int *n_reports,
                     int *mismatch) {
  *old_slot = outcome->old_slot;
  *old_vld = outcome->old_vld;
  *instance = outcome->instance;
  *seq = outcome->seq;
  *status = outcome->status;
  *flags = outcome->flags;
  *unrec = outcome->unrec;
  *exact = outcome->exact;
  *slot = outcome->slot;
  *slot_vld = outcome->slot_vld;
  *seg_off = (int)outcome->seg_off;
  *n_reports = outcome->n_reports;
  *mismatch = naive_mismatch;
}

int imd_ref_reads(void) { return (int)outcome->reads; }

// Reads of scan piece k, of the state piece at the index after the last
// scan piece, or of the bridge piece at -1
int imd_ref_piece_reads(int index) {
  if (index == IMD_PIECE_BRIDGE) return (int)outcome->bridge_reads;
  if (index < 0 || index >= IMD_PIECES_MAX) return 0;
  return (int)outcome->piece_reads[index];
}

void imd_ref_report(int index, int *rule, int *offset) {
  *rule = (int)outcome->reports[index].rule;
  *offset = (int)outcome->reports[index].offset;
}

// Piece and scan-order rank of a report, for the order checks of truncation
void imd_ref_report_order(int index, int *piece, int *rank) {
  *piece = outcome->reports[index].piece;
  *rank = outcome->reports[index].rank;
}

int imd_ref_pieces(void) { return outcome->pieces; }

int imd_ref_record_len(void) { return outcome->rec_len; }

int imd_ref_rgen(void) { return outcome->rgen; }

int imd_ref_naive_count(void) { return naive_count; }

void imd_ref_naive_report(int index, int *rule, int *offset) {
  *rule = (int)naive_rules[index];
  *offset = (int)naive_ends[index];
}

// HOST MEMORY
void imd_ref_host_read(long long addr, svBitVecVal *data) {
  uint8_t bytes[16];
  imd_host_read_bytes((uint64_t)addr, bytes, 16);
  for (int w = 0; w < 4; w++)
    data[w] = (svBitVecVal)bytes[4 * w] | (svBitVecVal)bytes[4 * w + 1] << 8 |
              (svBitVecVal)bytes[4 * w + 2] << 16 | (svBitVecVal)bytes[4 * w + 3] << 24;
}

void imd_ref_host_write(long long addr, const svBitVecVal *data, const svBitVecVal *strb) {
  for (int i = 0; i < 16; i++) {
    if (!((strb[0] >> i) & 1)) continue;
    uint8_t b = (uint8_t)(data[i / 4] >> (8 * (i % 4)));
    imd_host_write_bytes((uint64_t)addr + (uint64_t)i, &b, 1);
  }
}

void imd_ref_host_clear(void) { imd_host_clear(); }

#ifdef __cplusplus
}
#endif
