#include "imd_model.h"

#include "imd_walk.h"

#include <limits.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

// LINE LAYOUT, bit offsets in the 512-bit line
#define KIND_LSB 0
#define HDR_MAGIC_LSB 8
#define HDR_VERSION_LSB 40
#define HDR_NLINES_LSB 56

#define LINE_BYTES 64
#define BEAT_BYTES 16
#define PIECE_BYTES 512
#define OVERLAP_BYTES 63
#define STATE_THRESHOLD 1024
#define ROOT_LINE 1
#define UNREC_MAX 4095
#define REC_LEN_MAX 65535
#define RGEN_MASK 0xff
#define RGEN_HALF 0x80
#define FRAME_CYCLES 4
#define FRAME_PHASE 3  // cycle of a frame in which the flow store takes a header
#define HEADER_LAG 3   // cycles from the last beat to the flow store, less one per block

#define KIND_HEADER 4
#define IMAGE_MAGIC 0x494D4431u
#define IMAGE_VERSION 2

// STATE
typedef struct {
  int state;
  int epoch;
  int base;
  int limit;
  int count;  // pinned flows, unretired segments and attached slots
  int src_vld;  // attached to another tenant's slot
  int src_tenant;
  int src_slot;
} slot_t;

typedef struct {
  int floor;
  int cap;
  int held;
} allot_t;

typedef struct {
  int enable;
  int trunc;
  int flow_max;
  allot_t rec;
  allot_t piece;  // admitted only while piece admission is on
  int seq;
  int unrec;
  int stopped;
  int gen;
  int rgen;  // resets seen at admission, as stamped on segments
  int open_flows;
  int bridge_refused;  // no piece record for a bridge piece
  int cur_valid;
  int cur_slot;
  int next_epoch;
  slot_t slot[2];
  uint32_t cnt_segs;
  int in_flight[2];  // segments with a record to come, per half of the generation range
  int ring_log2;
  int ring_tail;
  int ring_held;     // from a tenant reset until the next tail write
} tenant_t;

typedef struct {
  int open;
  int owner;
  int gen;
  int slot;
  imd_state_t state;
  int gap;
  int instance;
  int epoch;    // epoch of the image the saved state belongs to
  int drained;  // pinned slot was drained, the pin was released
  uint32_t next_off;
} flow_t;

typedef struct {
  uint64_t page;
  uint8_t *data;
} host_page_t;

static struct {
  int num_tenants;
  int num_flows;
  int epoch_mask;
  int rm_lines;
  int seg_limit;
  int enable;
  int rec_shared;
  int piece_admit;
  int piece_shared;
  tenant_t tenant[IMD_MAX_TENANTS];
  flow_t flow[IMD_MAX_FLOWS];
  uint8_t *rm;
  host_page_t *pages;
  int n_pages;
  int cap_pages;
  imd_outcome_t out;
  imd_report_t *reports;
  int cap_reports;
  int piece;  // piece being walked
} m;

// BIT FIELDS
static uint32_t field(const uint8_t *line, int lsb, int width) {
  uint32_t v = 0;
  for (int i = 0; i < width; i++) {
    int bit = lsb + i;
    v |= (uint32_t)((line[bit >> 3] >> (bit & 7)) & 1) << i;
  }
  return v;
}

// HOST MEMORY
static uint8_t *host_page(uint64_t page, int create) {
  for (int i = 0; i < m.n_pages; i++)
    if (m.pages[i].page == page) return m.pages[i].data;
  if (!create) return NULL;
  if (m.n_pages == m.cap_pages) {
    m.cap_pages = m.cap_pages ? 2 * m.cap_pages : 64;
    m.pages = (host_page_t *)realloc(m.pages, sizeof(host_page_t) * m.cap_pages);
  }
  m.pages[m.n_pages].page = page;
  m.pages[m.n_pages].data = (uint8_t *)calloc(4096, 1);
  return m.pages[m.n_pages++].data;
}

void imd_host_clear(void) {
  for (int i = 0; i < m.n_pages; i++) free(m.pages[i].data);
  m.n_pages = 0;
}

void imd_host_write_bytes(uint64_t addr, const uint8_t *data, int len) {
  for (int i = 0; i < len; i++) {
    uint64_t a = addr + i;
    host_page(a >> 12, 1)[a & 4095] = data[i];
  }
}

void imd_host_read_bytes(uint64_t addr, uint8_t *data, int len) {
  for (int i = 0; i < len; i++) {
    uint64_t a = addr + i;
    uint8_t *page = host_page(a >> 12, 0);
    data[i] = page ? page[a & 4095] : 0;
  }
}

// CONFIGURATION
void imd_model_init(int num_tenants, int num_flows, int num_records, int rm_lines, int seg_limit) {
  free(m.rm);
  free(m.reports);
  m.reports = NULL;
  m.cap_reports = 0;
  memset(m.tenant, 0, sizeof(m.tenant));
  memset(m.flow, 0, sizeof(m.flow));
  m.num_tenants = num_tenants;
  m.num_flows = num_flows;
  m.rm_lines = rm_lines;
  m.seg_limit = seg_limit;
  m.epoch_mask = 0xff;
  m.enable = 0;
  m.rec_shared = num_records / 2;
  m.piece_admit = 0;
  m.piece_shared = 0;
  for (int i = 0; i < num_tenants; i++) {
    m.tenant[i].rec.floor = num_records / num_tenants / 4;
    m.tenant[i].rec.cap = num_records;
    m.tenant[i].flow_max = num_flows;
  }
  m.rm = (uint8_t *)calloc((size_t)rm_lines, LINE_BYTES);
}

void imd_model_global(int enable, int rec_shared) {
  m.enable = enable;
  m.rec_shared = rec_shared;
}

void imd_model_pieces(int enable, int piece_shared) {
  m.piece_admit = enable;
  m.piece_shared = piece_shared;
}

void imd_model_piece_limits(int tenant, int piece_floor, int piece_cap) {
  m.tenant[tenant].piece.floor = piece_floor;
  m.tenant[tenant].piece.cap = piece_cap;
}

void imd_model_piece_return(int tenant, int count) {
  allot_t *a = &m.tenant[tenant].piece;
  a->held = a->held > count ? a->held - count : 0;
}

void imd_model_epoch_width(int width) { m.epoch_mask = (1 << width) - 1; }

void imd_model_bridge_grant(int tenant, int grant) { m.tenant[tenant].bridge_refused = !grant; }

void imd_model_tenant(int tenant, int enable, int trunc, int flow_max, int rec_floor, int rec_cap) {
  tenant_t *t = &m.tenant[tenant];
  t->enable = enable;
  t->trunc = trunc;
  t->flow_max = flow_max;
  t->rec.floor = rec_floor;
  t->rec.cap = rec_cap;
}

// IMAGE COMMANDS
static void slot_release(tenant_t *t, int slot);

static void new_epoch(tenant_t *t, slot_t *s) {
  s->epoch = t->next_epoch;
  t->next_epoch = (t->next_epoch + 1) & m.epoch_mask;
}

static int slot_busy(const slot_t *s) { return s->state != IMD_SLOT_FREE && s->state != IMD_SLOT_FAILED; }

int imd_model_load(int tenant, int slot, uint64_t host_addr, int base, int limit, int dma_err) {
  tenant_t *t = &m.tenant[tenant];
  slot_t *s = &t->slot[slot];
  if (slot_busy(s)) return IMD_CMD_SLOT_BUSY;
  if (limit == 0 || base + limit > m.rm_lines) return IMD_CMD_BAD_REGION;
  for (int i = 0; i < m.num_tenants; i++)
    for (int j = 0; j < 2; j++) {
      slot_t *o = &m.tenant[i].slot[j];
      if (o->state == IMD_SLOT_FREE || o->state == IMD_SLOT_FAILED) continue;
      if (i == tenant && j == slot) continue;
      if (base < o->base + o->limit && o->base < base + limit) return IMD_CMD_OVERLAP;
    }

  s->base = base;
  s->limit = limit;
  s->count = 0;
  if (dma_err) {
    s->state = IMD_SLOT_FAILED;
    return IMD_CMD_DMA_ERR;
  }
  uint8_t hdr[LINE_BYTES];
  imd_host_read_bytes(host_addr, hdr, LINE_BYTES);
  int n_lines = (int)field(hdr, HDR_NLINES_LSB, 16);
  if (field(hdr, KIND_LSB, 4) != KIND_HEADER || field(hdr, HDR_MAGIC_LSB, 32) != IMAGE_MAGIC ||
      field(hdr, HDR_VERSION_LSB, 8) != IMAGE_VERSION || n_lines < 1 || n_lines > limit) {
    s->state = IMD_SLOT_FAILED;
    return IMD_CMD_BAD_HEADER;
  }
  imd_host_read_bytes(host_addr, m.rm + (size_t)base * LINE_BYTES, limit * LINE_BYTES);
  s->state = IMD_SLOT_READY;
  s->src_vld = 0;
  new_epoch(t, s);
  return IMD_CMD_OK;
}

// A freed slot that was attached gives its count on the source back
static void slot_free(slot_t *s) {
  s->state = IMD_SLOT_FREE;
  if (!s->src_vld) return;
  s->src_vld = 0;
  slot_release(&m.tenant[s->src_tenant], s->src_slot);
}

static void slot_release(tenant_t *t, int slot) {
  slot_t *s = &t->slot[slot];
  if (s->count > 0) s->count--;
  if (s->state == IMD_SLOT_DRAINING && s->count == 0) slot_free(s);
}

int imd_model_attach(int tenant, int slot, int src_tenant, int src_slot) {
  tenant_t *t = &m.tenant[tenant];
  slot_t *s = &t->slot[slot];
  slot_t *src = &m.tenant[src_tenant].slot[src_slot];
  if (tenant >= m.num_tenants || src_tenant >= m.num_tenants) return IMD_CMD_BAD_OP;
  if (slot_busy(s)) return IMD_CMD_SLOT_BUSY;
  if (src->state != IMD_SLOT_READY && src->state != IMD_SLOT_ACTIVE) return IMD_CMD_NOT_READY;
  s->base = src->base;
  s->limit = src->limit;
  s->count = 0;
  s->state = IMD_SLOT_READY;
  s->src_vld = 1;
  s->src_tenant = src_tenant;
  s->src_slot = src_slot;
  src->count++;
  new_epoch(t, s);
  return IMD_CMD_OK;
}

// Flows pinned to a drained slot lose their pin now and take a gap at
// their next segment.
int imd_model_drain(int tenant, int slot) {
  tenant_t *t = &m.tenant[tenant];
  slot_t *s = &t->slot[slot];
  if (tenant >= m.num_tenants) return IMD_CMD_BAD_OP;
  if (s->state != IMD_SLOT_READY && s->state != IMD_SLOT_ACTIVE && s->state != IMD_SLOT_DRAINING)
    return IMD_CMD_NOT_READY;
  if (t->cur_valid && t->cur_slot == slot) t->cur_valid = 0;
  for (int i = 0; i < m.num_flows; i++) {
    flow_t *f = &m.flow[i];
    if (!f->open || f->owner != tenant || f->gen != t->gen || f->drained) continue;
    if (f->slot != slot || f->epoch != s->epoch) continue;
    f->drained = 1;
    if (s->count > 0) s->count--;
  }
  s->state = IMD_SLOT_DRAINING;
  if (s->count == 0) slot_free(s);
  return IMD_CMD_OK;
}

int imd_model_activate(int tenant, int slot) {
  tenant_t *t = &m.tenant[tenant];
  slot_t *s = &t->slot[slot];
  if (s->state != IMD_SLOT_READY) return IMD_CMD_NOT_READY;
  if (t->cur_valid && t->cur_slot != slot) {
    slot_t *old = &t->slot[t->cur_slot];
    old->state = IMD_SLOT_DRAINING;
    if (old->count == 0) slot_free(old);
  }
  s->state = IMD_SLOT_ACTIVE;
  t->cur_valid = 1;
  t->cur_slot = slot;
  return IMD_CMD_OK;
}

// A reset that would move the generation into the other half while a
// segment of that half is in flight is refused, so no generation in flight
// comes back.
int imd_model_reset_tenant(int tenant) {
  tenant_t *t = &m.tenant[tenant];
  int next = (t->rgen + 1) & RGEN_MASK;
  if ((next & RGEN_HALF) != (t->rgen & RGEN_HALF) && t->in_flight[next >= RGEN_HALF] > 0)
    return IMD_CMD_RESET_BUSY;

  for (int i = 0; i < m.num_flows; i++) {
    flow_t *f = &m.flow[i];
    if (f->open && f->owner == tenant && f->gen == t->gen && !f->drained) slot_release(t, f->slot);
  }
  t->stopped = 0;
  t->gen++;
  t->rgen = next;
  t->open_flows = 0;
  t->seq = 0;
  t->ring_held = 1;
  return IMD_CMD_OK;
}

void imd_model_record_left(int tenant, int rgen) {
  tenant_t *t = &m.tenant[tenant];
  int half = (rgen & RGEN_MASK) >= RGEN_HALF;
  if (t->in_flight[half] > 0) t->in_flight[half]--;
}

int imd_model_in_flight(int tenant, int half) { return m.tenant[tenant].in_flight[half != 0]; }

// RING CREDIT
void imd_model_ring(int tenant, int log2) { m.tenant[tenant].ring_log2 = log2; }

void imd_model_tail_write(int tenant, int tail) {
  m.tenant[tenant].ring_tail = tail & 0xffff;
  m.tenant[tenant].ring_held = 0;
}

// A write that the next reset's hold overrides
void imd_model_tail_value(int tenant, int tail) { m.tenant[tenant].ring_tail = tail & 0xffff; }

int imd_model_ring_credit(int tenant, int head) {
  const tenant_t *t = &m.tenant[tenant];
  int size = 1 << t->ring_log2;
  int used = (head - t->ring_tail) & 0xffff;
  if (t->ring_held || t->ring_log2 == 0 || used >= size) return 0;
  return size - used;
}

int imd_model_ring_held(int tenant) { return m.tenant[tenant].ring_held; }

// A report not written before the reset is never written after it, so the
// record moves it to dropped and flags itself for software.
int imd_model_reset_record(int tenant, int rgen, int total, int written, int *dropped) {
  if ((rgen & RGEN_MASK) == m.tenant[tenant].rgen) {
    *dropped = -1;
    return 0;
  }
  *dropped = written < total ? total - written : 0;
  return IMD_FLAG_RESET;
}

int imd_model_slot_state(int tenant, int slot) { return m.tenant[tenant].slot[slot].state; }

int imd_model_stopped(int tenant) { return m.tenant[tenant].stopped; }

uint32_t imd_model_segments(int tenant) { return m.tenant[tenant].cnt_segs; }

// AUTOMATON WALK
static void add_report(void *arg, uint32_t rule, uint32_t index) {
  uint32_t seg_off = *(const uint32_t *)arg;
  if (m.out.n_reports == m.cap_reports) {
    m.cap_reports = m.cap_reports ? 2 * m.cap_reports : 256;
    m.reports = (imd_report_t *)realloc(m.reports, sizeof(imd_report_t) * m.cap_reports);
  }
  m.reports[m.out.n_reports].rule = rule;
  m.reports[m.out.n_reports].offset = seg_off + index;
  m.reports[m.out.n_reports].piece = m.piece;
  m.reports[m.out.n_reports].rank = m.out.n_reports;
  m.out.n_reports++;
}

// Walk data[first, last) from *state. Returns 0 on a malformed image.
static int walk(const slot_t *slot, uint32_t seg_off, const uint8_t *data, int first, int last,
                int own, imd_state_t *state) {
  imd_region_t region = {m.rm, (uint32_t)m.rm_lines, (uint32_t)slot->base, (uint32_t)slot->limit};
  uint32_t origin = seg_off + (uint32_t)first;
  imd_walk_t result;
  imd_walk(&region, *state, data + first, last - first, own - first, last - first, add_report,
           &origin, &result);
  *state = result.final_state;
  m.out.reads += result.reads;
  if (m.piece == IMD_PIECE_BRIDGE)
    m.out.bridge_reads += result.reads;
  else if (m.piece >= 0 && m.piece < IMD_PIECES_MAX)
    m.out.piece_reads[m.piece] += result.reads;
  return !result.malformed;
}

// ADMISSION
// The pool is charged with every tenant's units above its floor as the
// floor stands now, so a floor written while units are held moves them
// between the floor and the pool.
static allot_t *allot_of(tenant_t *t, int piece) { return piece ? &t->piece : &t->rec; }

static int take_unit(tenant_t *t, int piece) {
  allot_t *a = allot_of(t, piece);
  if (a->held < a->floor) {
    a->held++;
    return 1;
  }
  int shared = 0;
  for (int i = 0; i < m.num_tenants; i++) {
    const allot_t *other = allot_of(&m.tenant[i], piece);
    if (other->held > other->floor) shared += other->held - other->floor;
  }
  if (a->held < a->cap && shared < (piece ? m.piece_shared : m.rec_shared)) {
    a->held++;
    return 1;
  }
  return 0;
}

static int take_record(tenant_t *t) { return take_unit(t, 0); }

// Scan and state pieces of a segment, all or none. Only segments of one
// piece are sent while piece admission is on.
static int take_pieces(tenant_t *t, int len) {
  int count = (len + PIECE_BYTES - 1) / PIECE_BYTES + (len > STATE_THRESHOLD);
  for (int k = 0; k < count; k++) {
    if (!take_unit(t, 1)) {
      t->piece.held -= k;
      return 0;
    }
  }
  return 1;
}

void imd_model_retire(int tenant, int slot, int slot_vld, int old_slot, int old_vld) {
  tenant_t *t = &m.tenant[tenant];
  if (t->rec.held > 0) t->rec.held--;
  if (slot_vld) slot_release(t, slot);
  if (old_vld) slot_release(t, old_slot);
}

// SEGMENTS
static int flow_live(const flow_t *f, int tenant) {
  return f->open && f->owner == tenant && f->gen == m.tenant[tenant].gen;
}

static int flow_open_current(const flow_t *f) { return f->open && f->gen == m.tenant[f->owner].gen; }

static void make_gap(flow_t *f, int len) {
  m.out.gap_made = 1;
  f->next_off += (uint32_t)len;
  f->state.line = ROOT_LINE;
  f->state.pos = 0;
  f->state.depth = 0;
  f->gap = 1;
}

static void close_flow(flow_t *f) {
  tenant_t *t = &m.tenant[f->owner];
  f->open = 0;
  if (t->open_flows > 0) t->open_flows--;
  if (!f->drained) slot_release(t, f->slot);
  f->drained = 0;
}

static void pin(tenant_t *t, flow_t *f) {
  f->slot = t->cur_slot;
  f->epoch = t->slot[t->cur_slot].epoch;
  f->drained = 0;
  t->slot[f->slot].count++;
}

static imd_state_t root_state(void) {
  imd_state_t root = {ROOT_LINE, 0, 0};
  return root;
}

// Bridge piece of a migrating segment: bytes [0, 63) on the old image from
// the saved state, owning the same end offsets
static int bridge(tenant_t *t, imd_state_t saved, const uint8_t *data) {
  m.piece = IMD_PIECE_BRIDGE;
  return walk(&t->slot[m.out.old_slot], m.out.seg_off, data, 0, OVERLAP_BYTES, 0, &saved);
}

// Scan an accepted segment piece by piece. Returns 0 on a malformed image.
// Scan piece 0 of a migrating segment owns end offsets from 63 only, so it
// neither reports nor reads the output of bytes 0 to 62.
static int scan(tenant_t *t, flow_t *f, const uint8_t *data, int len, int migrate) {
  const slot_t *slot = &t->slot[f->slot];
  imd_state_t root = {ROOT_LINE, 0, 0};
  imd_state_t final_state = root;
  int pieces = (len + PIECE_BYTES - 1) / PIECE_BYTES;
  int ok = 1;

  for (int k = 0; k < pieces && ok; k++) {
    int first = k == 0 ? 0 : PIECE_BYTES * k - OVERLAP_BYTES;
    int last = PIECE_BYTES * (k + 1) < len ? PIECE_BYTES * (k + 1) : len;
    imd_state_t state = k == 0 ? f->state : root;
    m.piece = k;
    int own = k == 0 && migrate ? OVERLAP_BYTES : PIECE_BYTES * k;
    ok = walk(slot, m.out.seg_off, data, first, last, own, &state);
    if (k == pieces - 1) final_state = state;
  }

  if (ok && len > STATE_THRESHOLD) {
    final_state = root;
    m.piece = pieces;
    ok = walk(slot, m.out.seg_off, data, len - 64, len, len, &final_state);
  }

  f->state = ok ? final_state : root;
  if (!ok) f->gap = 1;
  return ok;
}

// First ingress refusal in stream order, or StOk. On one beat the TKEEP
// check comes first, then the length, then the block the beat starts. A
// piece-record refusal is placed past the last beat.
static int beat_status(int len, int keep_beat, int nobuf_beat) {
  int long_beat = len > m.seg_limit ? m.seg_limit / BEAT_BYTES : -1;
  int status = IMD_ST_OK;
  int at = INT_MAX;
  if (keep_beat >= 0) {
    status = IMD_ST_BAD_KEEP;
    at = keep_beat;
  }
  if (long_beat >= 0 && long_beat < at) {
    status = IMD_ST_TOO_LONG;
    at = long_beat;
  }
  if (nobuf_beat >= 0 && nobuf_beat < at) status = IMD_ST_NO_BUFFER;
  return status;
}

const imd_outcome_t *imd_model_segment(int tenant, int flow, int open, int close,
                                       const uint8_t *data, int len, int keep_beat,
                                       int nobuf_beat) {
  imd_outcome_t *o = &m.out;
  memset(o, 0, sizeof(*o));
  o->tenant = tenant;
  o->flow = flow;
  o->len = len;
  o->rec_len = len > REC_LEN_MAX ? REC_LEN_MAX : len;
  o->exact = 1;
  o->reports = NULL;
  if (tenant >= m.num_tenants) return o;

  tenant_t *t = &m.tenant[tenant];
  flow_t *f = &m.flow[flow];
  o->seq = t->seq;
  o->rgen = t->rgen;
  t->seq = (t->seq + 1) & 0xffff;
  t->cnt_segs++;

  // ingress, first beat then beat by beat
  int status = IMD_ST_OK;
  if (!t->enable || !m.enable)
    status = IMD_ST_TENANT_OFF;
  else if (t->stopped)
    status = IMD_ST_IMAGE_ERR;
  else
    status = beat_status(len, keep_beat, nobuf_beat);
  o->rec_vld = take_record(t);
  if (o->rec_vld) t->in_flight[o->rgen >= RGEN_HALF]++;
  if (!o->rec_vld) {
    if (t->unrec < UNREC_MAX) t->unrec++;
    if (flow_live(f, tenant)) make_gap(f, len);
    return o;
  }
  o->unrec = t->unrec;
  t->unrec = 0;
  if (status == IMD_ST_OK && m.piece_admit && !take_pieces(t, len)) status = IMD_ST_NO_BUFFER;
  o->flags = (open ? IMD_FLAG_OPEN : 0) | (close ? IMD_FLAG_CLOSE : 0);
  if (status != IMD_ST_OK) {
    o->status = status;
    if (flow_live(f, tenant)) make_gap(f, len);
    return o;
  }

  // flow store
  if (t->stopped)
    status = IMD_ST_IMAGE_ERR;
  else if (!t->cur_valid)
    status = IMD_ST_NO_IMAGE;
  else if (open) {
    if (flow_open_current(f) && f->owner != tenant)
      status = IMD_ST_NOT_OWNER;
    else if (!flow_live(f, tenant) && t->open_flows >= t->flow_max)
      status = IMD_ST_FLOW_QUOTA;
  } else if (!flow_open_current(f))
    status = IMD_ST_NOT_OPEN;
  else if (f->owner != tenant)
    status = IMD_ST_NOT_OWNER;
  if (status != IMD_ST_OK) {
    o->status = status;
    if (flow_live(f, tenant)) make_gap(f, len);
    return o;
  }

  if (open) {
    if (!flow_live(f, tenant))
      t->open_flows++;
    else if (!f->drained)
      slot_release(t, f->slot);
    f->open = 1;
    f->owner = tenant;
    f->gen = t->gen;
    f->next_off = 0;
    f->state.line = ROOT_LINE;
    f->state.pos = 0;
    f->state.depth = 0;
    f->gap = 0;
    f->instance++;
    pin(t, f);
  }

  // A flow whose slot was drained starts from the root on the active
  // image. A flow on an older live epoch migrates with a segment of 64
  // bytes or more that gets a piece record for its bridge piece, and other
  // segments stay on the old image.
  int migrate = 0;
  if (f->drained) {
    pin(t, f);
    f->state = root_state();
    f->gap = 1;
  } else if (f->slot != t->cur_slot && len >= LINE_BYTES && !t->bridge_refused) {
    migrate = 1;
    o->old_slot = f->slot;
    o->old_vld = 1;
    o->flags |= IMD_FLAG_MIGRATE;
    pin(t, f);
  }

  o->slot = f->slot;
  o->slot_vld = 1;
  if (len > 0)
    o->pieces = (len + PIECE_BYTES - 1) / PIECE_BYTES + (len > STATE_THRESHOLD) + migrate;
  o->instance = f->instance;
  o->seg_off = f->next_off;
  f->next_off += (uint32_t)len;
  t->slot[f->slot].count++;

  if (len > 0) {
    imd_state_t saved = f->state;
    int ok;
    if (f->gap) o->flags |= IMD_FLAG_GAP;
    f->gap = 0;
    if (migrate) f->state = root_state();
    ok = scan(t, f, data, len, migrate);
    if (ok && migrate) ok = bridge(t, saved, data);
    if (!ok) {
      t->stopped = 1;
      o->status = IMD_ST_IMAGE_ERR;
      o->exact = 0;
      f->state = root_state();
      f->gap = 1;
    }
  }
  o->reports = m.reports;

  if (close) close_flow(f);
  return o;
}

const imd_outcome_t *imd_model_rescan_root(const uint8_t *data) {
  imd_outcome_t *o = &m.out;
  flow_t f = m.flow[o->flow];
  f.state = root_state();
  o->n_reports = 0;
  o->reads = 0;
  o->bridge_reads = 0;
  memset(o->piece_reads, 0, sizeof(o->piece_reads));
  o->flags |= IMD_FLAG_GAP;
  if (!scan(&m.tenant[o->tenant], &f, data, o->len, 0)) o->exact = 0;
  o->reports = m.reports;
  return o;
}

// SEGMENTS ACROSS A TENANT RESET
// The flow store takes a header only in frame cycles. On an idle path the
// header reaches it HEADER_LAG cycles plus one per block after the last beat.
long long imd_model_late_slack(long long last, int len, long long reset) {
  long long phase = ((reset - 1 - FRAME_PHASE) % FRAME_CYCLES + FRAME_CYCLES) % FRAME_CYCLES;
  long long frame = reset - 1 - phase;
  return frame - HEADER_LAG - (len + LINE_BYTES - 1) / LINE_BYTES - last;
}

int imd_model_late_header(long long last, int len, long long reset, int alone) {
  if (imd_model_late_slack(last, len, reset) < 0) return 1;
  return alone ? 0 : -1;
}

// Every flow of the tenant is closed by then, so only an open passes, and
// it opens the flow in the new generation.
int imd_model_late_segment(int tenant, int flow, int instance, int status, int *flags) {
  tenant_t *t = &m.tenant[tenant];
  flow_t *f = &m.flow[flow];
  if (status != IMD_ST_OK) return status;
  if (!t->cur_valid)
    status = IMD_ST_NO_IMAGE;
  else if (flow_open_current(f) && f->owner != tenant)
    status = IMD_ST_NOT_OWNER;
  else if (!(*flags & IMD_FLAG_OPEN))
    status = IMD_ST_NOT_OPEN;
  else if (!flow_live(f, tenant) && t->open_flows >= t->flow_max)
    status = IMD_ST_FLOW_QUOTA;
  if (status != IMD_ST_OK) {
    *flags &= IMD_FLAG_OPEN | IMD_FLAG_CLOSE;
    return status;
  }

  // A flow that the segment closes stays closed.
  if (f->open && f->owner == tenant && f->instance == instance && f->gen != t->gen) {
    f->gen = t->gen;
    t->open_flows++;
    pin(t, f);
  }
  return status;
}
