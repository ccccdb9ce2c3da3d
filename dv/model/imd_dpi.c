#include "imd_dpi.h"

#include <stdlib.h>
#include <string.h>

#include "imd_image.h"
#include "imd_naive.h"

#define MAX_HANDLES 64
#define MAX_BYTES   65536

static imd_image_t *images[MAX_HANDLES];
static imd_naive_t *naives[MAX_HANDLES];

static uint8_t  staged[MAX_BYTES];
static int      staged_len;

static imd_walk_t last_walk;

static uint32_t *result_rules;
static uint32_t *result_ends;
static uint32_t  result_count;
static uint32_t  result_cap;

static imd_image_t *image_of(int handle)
{
  return (handle >= 0 && handle < MAX_HANDLES) ? images[handle] : NULL;
}

static imd_naive_t *naive_of(int handle)
{
  return (handle >= 0 && handle < MAX_HANDLES) ? naives[handle] : NULL;
}

static void reserve_results(uint32_t count)
{
  if (count <= result_cap)
    return;
  result_cap = count + 1024;
  result_rules = (uint32_t *)realloc(result_rules, result_cap * sizeof(uint32_t));
  result_ends = (uint32_t *)realloc(result_ends, result_cap * sizeof(uint32_t));
}

// STAGED BYTES
void imd_dpi_bytes_clear(void)
{
  staged_len = 0;
}

void imd_dpi_bytes_push(unsigned char value)
{
  if (staged_len < MAX_BYTES)
    staged[staged_len++] = value;
}

int imd_dpi_bytes_len(void)
{
  return staged_len;
}

unsigned char imd_dpi_bytes_get(int index)
{
  return (index >= 0 && index < staged_len) ? staged[index] : 0;
}

// IMAGES
int imd_dpi_image_new(void)
{
  for (int h = 0; h < MAX_HANDLES; h++)
    if (!images[h]) {
      images[h] = imd_image_new();
      return h;
    }
  return -1;
}

void imd_dpi_image_free(int handle)
{
  imd_image_t *image = image_of(handle);
  if (image) {
    imd_image_free(image);
    images[handle] = NULL;
  }
}

int imd_dpi_image_add(int handle, int rule)
{
  imd_image_t *image = image_of(handle);
  return image ? imd_image_add(image, staged, staged_len, (uint32_t)rule) : IMD_ERR_ARG;
}

int imd_dpi_image_build(int handle)
{
  imd_image_t *image = image_of(handle);
  return image ? imd_image_build(image) : IMD_ERR_ARG;
}

int imd_dpi_image_set_paths(int handle, int on)
{
  imd_image_t *image = image_of(handle);
  return image ? imd_image_set_paths(image, on) : IMD_ERR_ARG;
}

int imd_dpi_image_set_layout(int handle, int leaves, int implicit)
{
  imd_image_t *image = image_of(handle);
  return image ? imd_image_set_layout(image, leaves, implicit) : IMD_ERR_ARG;
}

int imd_dpi_image_count(int handle, int what)
{
  imd_image_t *image = image_of(handle);
  return image ? (int)imd_image_count(image, what) : -1;
}

int imd_dpi_image_nodes(int handle)
{
  imd_image_t *image = image_of(handle);
  return image ? (int)imd_image_nodes(image) : 0;
}

int imd_dpi_image_lines(int handle)
{
  imd_image_t *image = image_of(handle);
  return image ? (int)imd_image_lines(image) : 0;
}

int imd_dpi_image_line(int handle, int line, svBitVecVal *data)
{
  imd_image_t *image = image_of(handle);
  const uint8_t *bytes = image ? imd_image_line(image, (uint32_t)line) : NULL;
  for (int word = 0; word < IMD_LINE_BYTES / 4; word++) {
    uint32_t value = 0;
    if (bytes)
      value = (uint32_t)bytes[4 * word] | (uint32_t)bytes[4 * word + 1] << 8 |
              (uint32_t)bytes[4 * word + 2] << 16 | (uint32_t)bytes[4 * word + 3] << 24;
    data[word] = value;
  }
  return bytes ? 0 : -1;
}

int imd_dpi_image_state(int handle, int start_line, int start_pos, int *line, int *pos,
                        int *depth)
{
  imd_image_t *image = image_of(handle);
  imd_state_t start = {(uint32_t)start_line, (uint32_t)start_pos, 0};
  imd_state_t state = {0, 0, 0};
  int result = image ? imd_image_state(image, start, staged, staged_len, &state) : IMD_ERR_ARG;
  *line = (int)state.line;
  *pos = (int)state.pos;
  *depth = (int)state.depth;
  return result;
}

int imd_dpi_image_corrupt(int handle, int kind, int seed)
{
  imd_image_t *image = image_of(handle);
  if (!image)
    return IMD_ERR_ARG;
  uint8_t trigger[IMD_MAX_DEPTH + 1];
  int len = 0;
  int result = imd_image_corrupt(image, kind, (uint32_t)seed, trigger, &len);
  if (result == IMD_OK) {
    memcpy(staged, trigger, (size_t)len);
    staged_len = len;
  }
  return result;
}

int imd_dpi_image_corrupt_deep(int handle, int seed)
{
  imd_image_t *image = image_of(handle);
  if (!image)
    return IMD_ERR_ARG;
  uint8_t trigger[IMD_MAX_DEPTH + 1];
  int len = 0;
  int result = imd_image_corrupt_deep(image, (uint32_t)seed, trigger, &len);
  if (result == IMD_OK) {
    memcpy(staged, trigger, (size_t)len);
    staged_len = len;
  }
  return result;
}

int imd_dpi_image_walk(int handle, int limit, int start_line, int start_pos, int start_depth,
                       int own_lo, int own_hi, int *malformed, int *reads,
                       int *final_line, int *final_pos, int *final_depth)
{
  imd_image_t *image = image_of(handle);
  imd_walk_t walk;
  memset(&walk, 0, sizeof(walk));
  imd_state_t start = {(uint32_t)start_line, (uint32_t)start_pos, (uint32_t)start_depth};

  uint32_t room = 4096;
  imd_match_t *matches = (imd_match_t *)malloc(room * sizeof(imd_match_t));
  int result = image ? imd_image_walk(image, (uint32_t)limit, start, staged, staged_len,
                                      own_lo, own_hi, matches, room, &walk)
                     : IMD_ERR_ARG;
  if (result == IMD_OK && walk.n_matches > room) {
    room = walk.n_matches;
    matches = (imd_match_t *)realloc(matches, room * sizeof(imd_match_t));
    imd_image_walk(image, (uint32_t)limit, start, staged, staged_len, own_lo, own_hi,
                   matches, room, &walk);
  }

  reserve_results(walk.n_matches);
  for (uint32_t i = 0; i < walk.n_matches; i++) {
    result_rules[i] = matches[i].rule;
    result_ends[i] = matches[i].end;
  }
  result_count = walk.n_matches;
  free(matches);

  last_walk = walk;
  *malformed = walk.malformed;
  *reads = (int)walk.reads;
  *final_line = (int)walk.final_state.line;
  *final_pos = (int)walk.final_state.pos;
  *final_depth = (int)walk.final_state.depth;
  return result == IMD_OK ? (int)result_count : -1;
}

int imd_dpi_walk_stat(int which)
{
  switch (which) {
  case 0:  return (int)last_walk.deepest;
  case 1:  return (int)last_walk.deep_misses;
  case 2:  return (int)last_walk.failure_reads;
  case 3:  return (int)last_walk.path_bytes;
  case 4:  return (int)last_walk.byte_reads_max;
  default: return -1;
  }
}

// NAIVE MATCHER
int imd_dpi_naive_new(void)
{
  for (int h = 0; h < MAX_HANDLES; h++)
    if (!naives[h]) {
      naives[h] = imd_naive_new();
      return h;
    }
  return -1;
}

void imd_dpi_naive_free(int handle)
{
  imd_naive_t *naive = naive_of(handle);
  if (naive) {
    imd_naive_free(naive);
    naives[handle] = NULL;
  }
}

int imd_dpi_naive_add(int handle, int rule)
{
  imd_naive_t *naive = naive_of(handle);
  return naive ? imd_naive_add(naive, staged, staged_len, (uint32_t)rule) : -1;
}

int imd_dpi_naive_scan(int handle, int own_lo, int own_hi)
{
  imd_naive_t *naive = naive_of(handle);
  if (!naive)
    return -1;
  uint32_t count = imd_naive_scan(naive, staged, staged_len, own_lo, own_hi,
                                  result_rules, result_ends, result_cap);
  if (count > result_cap) {
    reserve_results(count);
    imd_naive_scan(naive, staged, staged_len, own_lo, own_hi,
                   result_rules, result_ends, result_cap);
  }
  result_count = count;
  return (int)count;
}

// RESULTS
void imd_dpi_result(int index, int *rule, int *end)
{
  if (index >= 0 && (uint32_t)index < result_count) {
    *rule = (int)result_rules[index];
    *end = (int)result_ends[index];
  } else {
    *rule = -1;
    *end = -1;
  }
}
