#include <ctype.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include "imd_regs.h"

/* Checks the register header against the register tables of the interface
   specification, which is read as text. Every register, counter and
   interrupt cause of the tables must be in the header at the same offset
   with the same fields, and the header must hold no register the tables
   lack. */

#define MAX_FIELDS 8
#define MAX_LINES 4000
#define MAX_CELLS 6
#define CELL_LEN 512

typedef struct {
  const char *name;
  unsigned mask;
} field_t;

typedef struct {
  const char *name;
  unsigned addr;
  int has_reset;
  unsigned reset;
  field_t fields[MAX_FIELDS];
  int seen;
} reg_t;

#define F(n) {#n, n##_MASK}
#define NO_RESET 0, 0
#define RESET(v) 1, (v)

static reg_t global_regs[] = {
  {"RegId", IMD_REG_ID, RESET(IMD_ID_VALUE), {{0, 0}}, 0},
  {"RegCfg0", IMD_REG_CFG0, NO_RESET,
   {F(IMD_CFG0_LANES), F(IMD_CFG0_BANKS), F(IMD_CFG0_TENANTS), F(IMD_CFG0_CTX)}, 0},
  {"RegCfg1", IMD_REG_CFG1, NO_RESET, {F(IMD_CFG1_FLOWS), F(IMD_CFG1_BLOCKS)}, 0},
  {"RegStatus", IMD_REG_STATUS, RESET(0), {F(IMD_STATUS_INIT_DONE), F(IMD_STATUS_CMD_BUSY)}, 0},
  {"RegCtrl", IMD_REG_CTRL, RESET(0), {F(IMD_CTRL_ENABLE)}, 0},
  {"RegIrqStatus", IMD_REG_IRQ_STATUS, RESET(0),
   {F(IMD_IRQ_CMD_DONE), F(IMD_IRQ_STOPPED), F(IMD_IRQ_RING_ERR), F(IMD_IRQ_SLOT_FREE)}, 0},
  {"RegIrqEnable", IMD_REG_IRQ_ENABLE, RESET(0), {{"IMD_IRQ_ALL_MASK", IMD_IRQ_ALL_MASK}}, 0},
  {"RegBlkShared", IMD_REG_BLK_SHARED, NO_RESET, {F(IMD_SHARED)}, 0},
  {"RegRecShared", IMD_REG_REC_SHARED, NO_RESET, {F(IMD_SHARED)}, 0},
  {"RegPieceShared", IMD_REG_PIECE_SHARED, NO_RESET, {F(IMD_SHARED)}, 0},
  {"RegCmd", IMD_REG_CMD, NO_RESET,
   {F(IMD_CMD_OP), F(IMD_CMD_TENANT), F(IMD_CMD_SLOT), F(IMD_CMD_SRC_TENANT),
    F(IMD_CMD_SRC_SLOT)}, 0},
  {"RegCmdHostLo", IMD_REG_CMD_HOST_LO, RESET(0), {F(IMD_CMD_HOST_LO)}, 0},
  {"RegCmdHostHi", IMD_REG_CMD_HOST_HI, RESET(0), {{"whole word", 0xFFFFFFFFu}}, 0},
  {"RegCmdRegion", IMD_REG_CMD_REGION, RESET(0), {F(IMD_REGION_BASE), F(IMD_REGION_LIMIT)}, 0},
  {"RegCmdStatus", IMD_REG_CMD_STATUS, RESET(0),
   {F(IMD_CMD_STATUS_BUSY), F(IMD_CMD_STATUS_RESULT)}, 0},
  {"RegBadTenant", IMD_REG_BAD_TENANT, RESET(0), {{0, 0}}, 0},
  {"RegStoppedLo", IMD_REG_STOPPED_LO, RESET(0), {{0, 0}}, 0},
  {"RegStoppedHi", IMD_REG_STOPPED_HI, RESET(0), {{0, 0}}, 0},
  {"RegRingErrLo", IMD_REG_RING_ERR_LO, RESET(0), {{0, 0}}, 0},
  {"RegRingErrHi", IMD_REG_RING_ERR_HI, RESET(0), {{0, 0}}, 0},
  {"RegVersion", IMD_REG_VERSION,
   RESET(IMD_FIELD_SET(IMD_VERSION_IMAGE, IMD_VERSION_IMAGE) |
         IMD_FIELD_SET(IMD_VERSION_MAP, IMD_VERSION_MAP)),
   {F(IMD_VERSION_IMAGE), F(IMD_VERSION_MAP)}, 0},
  {"RegCfg2", IMD_REG_CFG2, NO_RESET, {F(IMD_CFG2_RECORDS), F(IMD_CFG2_PIECES)}, 0},
  {"RegCfg3", IMD_REG_CFG3, NO_RESET, {F(IMD_CFG3_RM_LINES), F(IMD_CFG3_MAX_SEG)}, 0},
};

static reg_t tenant_regs[] = {
  {"RegTCtrl", IMD_T_CTRL, RESET(0),
   {F(IMD_T_CTRL_ENABLE), F(IMD_T_CTRL_TRUNC), F(IMD_T_CTRL_RING_EN)}, 0},
  {"RegTStatus", IMD_T_STATUS, RESET(0),
   {F(IMD_T_STATUS_STOPPED), F(IMD_T_STATUS_RING_ERR), F(IMD_T_STATUS_CUR_VALID),
    F(IMD_T_STATUS_CUR_SLOT)}, 0},
  {"RegTReadQuantum", IMD_T_READ_QUANTUM, NO_RESET, {F(IMD_T_READ_QUANTUM)}, 0},
  {"RegTRptQuantum", IMD_T_RPT_QUANTUM, NO_RESET, {F(IMD_T_RPT_QUANTUM)}, 0},
  {"RegTCtxLimits", IMD_T_CTX_LIMITS, NO_RESET, {F(IMD_T_CTX_MIN), F(IMD_T_CTX_MAX)}, 0},
  {"RegTBlkLimits", IMD_T_BLK_LIMITS, NO_RESET, {F(IMD_T_FLOOR), F(IMD_T_CAP)}, 0},
  {"RegTRecLimits", IMD_T_REC_LIMITS, NO_RESET, {F(IMD_T_FLOOR), F(IMD_T_CAP)}, 0},
  {"RegTPieceLimits", IMD_T_PIECE_LIMITS, NO_RESET, {F(IMD_T_FLOOR), F(IMD_T_CAP)}, 0},
  {"RegTFlowMax", IMD_T_FLOW_MAX, NO_RESET, {F(IMD_T_FLOW_MAX)}, 0},
  {"RegTRingBaseLo", IMD_T_RING_BASE_LO, RESET(0), {F(IMD_T_RING_BASE_LO)}, 0},
  {"RegTRingBaseHi", IMD_T_RING_BASE_HI, RESET(0), {{"whole word", 0xFFFFFFFFu}}, 0},
  {"RegTRingSize", IMD_T_RING_SIZE, RESET(IMD_RING_LOG2_MIN), {F(IMD_T_RING_LOG2)}, 0},
  {"RegTRingTail", IMD_T_RING_TAIL, RESET(0), {F(IMD_T_RING_PTR)}, 0},
  {"RegTRingHead", IMD_T_RING_HEAD, RESET(0), {F(IMD_T_RING_PTR)}, 0},
  {"RegTSlot0", IMD_T_SLOT0, RESET(0),
   {F(IMD_T_SLOT_STATE), F(IMD_T_SLOT_EPOCH), F(IMD_T_SLOT_COUNT)}, 0},
  {"RegTSlot1", IMD_T_SLOT1, RESET(0),
   {F(IMD_T_SLOT_STATE), F(IMD_T_SLOT_EPOCH), F(IMD_T_SLOT_COUNT)}, 0},
  {"RegTSlotRegion0", IMD_T_SLOT_REGION0, RESET(0), {F(IMD_REGION_BASE), F(IMD_REGION_LIMIT)}, 0},
  {"RegTSlotRegion1", IMD_T_SLOT_REGION1, RESET(0), {F(IMD_REGION_BASE), F(IMD_REGION_LIMIT)}, 0},
};

#define CNT(n, off) {n, off, NO_RESET, {{0, 0}}, 0}

static reg_t counters[] = {
  CNT("RegCntSegs", IMD_CNT_SEGS), CNT("RegCntPieces", IMD_CNT_PIECES),
  CNT("RegCntReads", IMD_CNT_READS), CNT("RegCntReports", IMD_CNT_REPORTS),
  CNT("RegCntNoRecord", IMD_CNT_NO_RECORD), CNT("RegCntBytes", IMD_CNT_BYTES),
  CNT("RegCntWritten", IMD_CNT_WRITTEN), CNT("RegCntDropped", IMD_CNT_DROPPED),
  CNT("RegCntStatus0", IMD_CNT_STATUS(0)), CNT("RegCntStatus1", IMD_CNT_STATUS(1)),
  CNT("RegCntStatus2", IMD_CNT_STATUS(2)), CNT("RegCntStatus3", IMD_CNT_STATUS(3)),
  CNT("RegCntStatus4", IMD_CNT_STATUS(4)), CNT("RegCntStatus5", IMD_CNT_STATUS(5)),
  CNT("RegCntStatus6", IMD_CNT_STATUS(6)), CNT("RegCntStatus7", IMD_CNT_STATUS(7)),
  CNT("RegCntStatus8", IMD_CNT_STATUS(8)), CNT("RegCntStatus9", IMD_CNT_STATUS(9)),
  CNT("RegCntStops", IMD_CNT_STOPS), CNT("RegCntLoads", IMD_CNT_LOADS),
  CNT("RegCntLoadErrs", IMD_CNT_LOAD_ERRS),
};

/* Interrupt causes by the words that open their cause cell */
static reg_t causes[] = {
  {"command done", IMD_IRQ_CMD_DONE_SHIFT, NO_RESET, {F(IMD_IRQ_CMD_DONE)}, 0},
  {"tenant stopped", IMD_IRQ_STOPPED_SHIFT, NO_RESET, {F(IMD_IRQ_STOPPED)}, 0},
  {"ring error", IMD_IRQ_RING_ERR_SHIFT, NO_RESET, {F(IMD_IRQ_RING_ERR)}, 0},
  {"slot freed", IMD_IRQ_SLOT_FREE_SHIFT, NO_RESET, {F(IMD_IRQ_SLOT_FREE)}, 0},
};

#define COUNT(a) (sizeof(a) / sizeof(a[0]))

static int errors;
static int checks;

static void fail(const char *what, const char *name, unsigned got, unsigned want) {
  errors++;
  printf("FAILED: %s %s: header 0x%X, specification 0x%X\n", what, name, got, want);
}

static void expect(const char *what, const char *name, unsigned got, unsigned want) {
  checks++;
  if (got != want) fail(what, name, got, want);
}

/* SPECIFICATION TEXT */
static char *lines[MAX_LINES];
static int num_lines;

static int read_spec(const char *path) {
  FILE *f = fopen(path, "r");
  char buf[1024];
  if (!f) return 0;
  while (fgets(buf, sizeof buf, f) && num_lines < MAX_LINES) {
    size_t n = strlen(buf);
    while (n > 0 && (buf[n - 1] == '\n' || buf[n - 1] == '\r')) buf[--n] = 0;
    lines[num_lines] = malloc(n + 1);
    memcpy(lines[num_lines], buf, n + 1);
    num_lines++;
  }
  fclose(f);
  return num_lines > 0;
}

/* Line of the section title, underlined by the next line, or -1 */
static int find_section(const char *title) {
  for (int i = 0; i + 1 < num_lines; i++) {
    if (strcmp(lines[i], title) == 0 && lines[i + 1][0] != 0 &&
        strspn(lines[i + 1], "=-~^") == strlen(lines[i + 1])) {
      return i;
    }
  }
  return -1;
}

static int is_underline(int i) {
  return i > 0 && lines[i][0] != 0 && lines[i - 1][0] != 0 &&
         strspn(lines[i], "=-~^") == strlen(lines[i]) && strlen(lines[i]) >= 3;
}

/* Rows of the first list-table after the section title, header row
   skipped. Each row is up to MAX_CELLS cells of text. Returns the count. */
typedef struct {
  char cell[MAX_CELLS][CELL_LEN];
  int cells;
} row_t;

static int table_rows(int section, row_t *rows, int max_rows) {
  int i = section + 2;
  int n = -1;
  while (i < num_lines && !strstr(lines[i], ".. list-table::")) {
    if (is_underline(i)) return 0;
    i++;
  }
  for (i++; i < num_lines; i++) {
    const char *l = lines[i];
    const char *t = l + strspn(l, " ");
    if (l[0] != ' ' && l[0] != 0) break;
    if (strncmp(t, "* - ", 4) == 0) {
      n++;
      if (n > max_rows) break;
      if (n > 0) {
        memset(&rows[n - 1], 0, sizeof(row_t));
        rows[n - 1].cells = 1;
        snprintf(rows[n - 1].cell[0], CELL_LEN, "%s", t + 4);
      }
    } else if (strncmp(t, "- ", 2) == 0 && n > 0) {
      row_t *r = &rows[n - 1];
      if (r->cells < MAX_CELLS) snprintf(r->cell[r->cells++], CELL_LEN, "%s", t + 2);
    } else if (*t != 0 && n > 0 && *t != ':') {
      row_t *r = &rows[n - 1];
      size_t used = strlen(r->cell[r->cells - 1]);
      snprintf(r->cell[r->cells - 1] + used, CELL_LEN - used, " %s", t);
    }
  }
  return n > 0 ? n : 0;
}

/* The k-th ``name`` of a cell, or 0 */
static int quoted(const char *cell, int k, char *out, size_t size) {
  const char *p = cell;
  for (int i = 0; i <= k; i++) {
    const char *a = strstr(p, "``");
    const char *b;
    if (!a) return 0;
    b = strstr(a + 2, "``");
    if (!b) return 0;
    if (i == k) {
      size_t n = (size_t)(b - a - 2) < size - 1 ? (size_t)(b - a - 2) : size - 1;
      memcpy(out, a + 2, n);
      out[n] = 0;
      return 1;
    }
    p = b + 2;
  }
  return 0;
}

/* Mask of every [hi:lo] and [bit] in the text, 0 if a range repeats */
static int field_masks(const char *text, unsigned *masks, int max) {
  int n = 0;
  for (const char *p = strchr(text, '['); p; p = strchr(p + 1, '[')) {
    unsigned hi, lo;
    char close;
    if (sscanf(p, "[%u:%u%c", &hi, &lo, &close) == 3 && close == ']') {
    } else if (sscanf(p, "[%u%c", &hi, &close) == 2 && close == ']') {
      lo = hi;
    } else {
      continue;
    }
    if (n < max && hi < 32 && lo <= hi) {
      masks[n++] = (hi == 31 && lo == 0) ? 0xFFFFFFFFu : (((1u << (hi - lo + 1)) - 1u) << lo);
    }
  }
  return n;
}

static reg_t *lookup(reg_t *regs, size_t count, const char *name) {
  for (size_t i = 0; i < count; i++) {
    if (strcmp(regs[i].name, name) == 0) return &regs[i];
  }
  return 0;
}

static void check_fields(reg_t *r, const char *text) {
  unsigned spec[MAX_FIELDS * 2];
  int n = field_masks(text, spec, MAX_FIELDS * 2);
  int hdr = 0;
  while (hdr < MAX_FIELDS && r->fields[hdr].name) hdr++;
  checks++;
  if (n != hdr) {
    errors++;
    printf("FAILED: %s has %d fields in the header and %d in the specification\n", r->name, hdr, n);
    return;
  }
  for (int i = 0; i < hdr; i++) {
    int found = 0;
    for (int j = 0; j < n; j++) found |= (spec[j] == r->fields[i].mask);
    checks++;
    if (!found) {
      errors++;
      printf("FAILED: %s field %s mask 0x%08X is not in the specification (%s)\n", r->name,
             r->fields[i].name, r->fields[i].mask, text);
    }
  }
}

static unsigned number(const char *text, int *ok) {
  char *end;
  unsigned long v = strtoul(text, &end, 0);
  *ok = (end != text) && (*end == 0 || *end == ' ' || *end == ',');
  return (unsigned)v;
}

/* Register tables: address, name, access, reset, fields */
static void check_reg_table(const char *title, reg_t *regs, size_t count) {
  static row_t rows[128];
  int section = find_section(title);
  int n;
  if (section < 0) {
    errors++;
    printf("FAILED: no section %s\n", title);
    return;
  }
  n = table_rows(section, rows, 128);
  if (n == 0) {
    errors++;
    printf("FAILED: no table in %s\n", title);
  }
  for (int i = 0; i < n; i++) {
    const char *addr = rows[i].cell[0];
    char name[64];
    for (int k = 0; quoted(rows[i].cell[1], k, name, sizeof name); k++) {
      reg_t *r = lookup(regs, count, name);
      unsigned a;
      int ok;
      if (!r) {
        errors++;
        printf("FAILED: %s of the specification is not in the header\n", name);
        continue;
      }
      r->seen++;
      a = number(addr, &ok);
      if (!ok) {
        errors++;
        printf("FAILED: address '%s' of %s does not parse\n", addr, name);
      }
      expect("offset of", name, r->addr, a);
      addr = strchr(addr, ',') ? strchr(addr, ',') + 1 : addr;
      addr += strspn(addr, " ");
      if (rows[i].cells < 5) {
        errors++;
        printf("FAILED: row of %s has %d cells\n", name, rows[i].cells);
        continue;
      }
      if (r->has_reset) {
        unsigned v = number(rows[i].cell[3], &ok);
        checks++;
        if (!ok) {
          errors++;
          printf("FAILED: reset '%s' of %s does not parse\n", rows[i].cell[3], name);
        } else {
          expect("reset of", name, r->reset, v);
        }
      }
      check_fields(r, rows[i].cell[4]);
    }
  }
  for (size_t i = 0; i < count; i++) {
    checks++;
    if (regs[i].seen != 1) {
      errors++;
      printf("FAILED: %s appears %d times in %s\n", regs[i].name, regs[i].seen, title);
    }
  }
}

/* Counter table: offset, or "base + step s" for a numbered range */
static void check_counters(void) {
  static row_t rows[64];
  int section = find_section("Counters");
  int n = 0;
  int total = 0;
  if (section < 0) {
    errors++;
    printf("FAILED: no section Counters\n");
    return;
  }
  n = table_rows(section, rows, 64);
  for (int i = 0; i < n; i++) {
    char first[64];
    char last[64];
    unsigned base, step = 0;
    int ok;
    char s;
    if (!quoted(rows[i].cell[1], 0, first, sizeof first)) continue;
    base = number(rows[i].cell[0], &ok);
    if (!ok) {
      errors++;
      printf("FAILED: counter offset '%s' does not parse\n", rows[i].cell[0]);
      continue;
    }
    if (quoted(rows[i].cell[1], 1, last, sizeof last)) {
      /* RegCntStatus0 to RegCntStatus9 at base + step s */
      size_t stem = strcspn(first, "0123456789");
      unsigned from = (unsigned)atoi(first + stem);
      unsigned to = (unsigned)atoi(last + stem);
      const char *plus = strchr(rows[i].cell[0], '+');
      if (!plus || sscanf(plus, "+ %u %c", &step, &s) != 2) {
        errors++;
        printf("FAILED: counter range '%s' does not parse\n", rows[i].cell[0]);
        continue;
      }
      for (unsigned k = from; k <= to; k++) {
        char name[64];
        reg_t *r;
        snprintf(name, sizeof name, "%.*s%u", (int)stem, first, k);
        r = lookup(counters, COUNT(counters), name);
        total++;
        if (!r) {
          errors++;
          printf("FAILED: %s of the specification is not in the header\n", name);
          continue;
        }
        r->seen++;
        expect("offset of", name, r->addr, base + step * (k - from));
      }
    } else {
      reg_t *r = lookup(counters, COUNT(counters), first);
      total++;
      if (!r) {
        errors++;
        printf("FAILED: %s of the specification is not in the header\n", first);
        continue;
      }
      r->seen++;
      expect("offset of", first, r->addr, base);
    }
  }
  expect("counter count", "IMD_CNT_NUM", IMD_CNT_NUM, (unsigned)total);
  expect("first status counter", "IMD_CNT_STATUS0", IMD_CNT_STATUS0, IMD_CNT_STATUS(0));
  for (size_t i = 0; i < COUNT(counters); i++) {
    checks++;
    if (counters[i].seen != 1) {
      errors++;
      printf("FAILED: %s appears %d times in Counters\n", counters[i].name, counters[i].seen);
    }
  }
}

static void check_causes(void) {
  static row_t rows[16];
  int section = find_section("Interrupts");
  int n = section < 0 ? 0 : table_rows(section, rows, 16);
  for (int i = 0; i < n; i++) {
    int ok;
    unsigned bit = number(rows[i].cell[0], &ok);
    int matched = 0;
    for (size_t c = 0; c < COUNT(causes); c++) {
      if (strncmp(rows[i].cell[1], causes[c].name, strlen(causes[c].name)) == 0) {
        causes[c].seen++;
        matched = 1;
        expect("bit of cause", causes[c].name, causes[c].addr, bit);
        expect("mask of cause", causes[c].name, causes[c].fields[0].mask, 1u << bit);
      }
    }
    if (!matched) {
      errors++;
      printf("FAILED: interrupt cause '%s' is not in the header\n", rows[i].cell[1]);
    }
  }
  for (size_t c = 0; c < COUNT(causes); c++) {
    checks++;
    if (causes[c].seen != 1) {
      errors++;
      printf("FAILED: cause %s appears %d times in Interrupts\n", causes[c].name, causes[c].seen);
    }
  }
}

/* "0x1000 + 0x80 t" and the counter page sentences, which may break across
   lines, so the text is searched as one string */
static void check_pages(void) {
  int tenant = 0, page = 0, high = 0, holes = 0;
  size_t size = 1;
  char *text;
  char *at;
  for (int i = 0; i < num_lines; i++) size += strlen(lines[i]) + 1;
  text = malloc(size);
  at = text;
  for (int i = 0; i < num_lines; i++) at += sprintf(at, "%s ", lines[i]);
  for (char *q = text; (q = strstr(q, "  ")) != 0;) memmove(q, q + 1, strlen(q));
  for (const char *p = text; *p; p++) {
    unsigned a, b, c, d;
    if (strncmp(p, "registers sit at ", 17) == 0 && sscanf(p, "registers sit at %x + %x t", &a, &b) == 2) {
      tenant++;
      expect("tenant base", "IMD_TENANT_BASE", IMD_TENANT_BASE, a);
      expect("tenant stride", "IMD_TENANT_STRIDE", IMD_TENANT_STRIDE, b);
    }
    if (strncmp(p, "low word at ", 12) == 0 &&
        sscanf(p, "low word at %x + %x t + %u k", &a, &b, &c) == 3) {
      page++;
      expect("counter base", "IMD_CNT_BASE", IMD_CNT_BASE, a);
      expect("counter stride", "IMD_CNT_STRIDE", IMD_CNT_STRIDE, b);
      expect("counter step", "IMD_CNT_PIECES", IMD_CNT_PIECES - IMD_CNT_SEGS, c);
    }
    if (strncmp(p, "high word ", 10) == 0 && sscanf(p, "high word %u bytes above", &a) == 1) {
      high++;
      expect("high word", "IMD_CNT_HI", IMD_CNT_HI, a);
    }
    if (strncmp(p, "Offsets from ", 13) == 0 && sscanf(p, "Offsets from %x to %x", &c, &d) == 2) {
      holes++;
      expect("first unmapped counter offset", "IMD_CNT_NUM", 8u * IMD_CNT_NUM, c);
      expect("last counter offset", "IMD_CNT_STRIDE", IMD_CNT_STRIDE - 1u, d);
    }
  }
  free(text);
  if (tenant != 1 || page != 1 || high != 1 || holes != 1) {
    errors++;
    printf("FAILED: page sentences found %d %d %d %d times, expected once each\n", tenant, page,
           high, holes);
  }
}

int main(int argc, char **argv) {
  const char *path = 0;
  for (int i = 1; i < argc; i++) {
    if (argv[i][0] != '+') path = argv[i];
  }
  if (!path || !read_spec(path)) {
    printf("FAILED: cannot read the specification %s\n", path ? path : "(none given)");
    return 1;
  }
  check_reg_table("Global registers", global_regs, COUNT(global_regs));
  check_reg_table("Per-tenant registers", tenant_regs, COUNT(tenant_regs));
  check_counters();
  check_causes();
  check_pages();
  printf("regs_spec: %d checks, %d failed\n", checks, errors);
  if (errors == 0 && checks > 0) printf("TEST PASSED\n");
  return errors != 0;
}
