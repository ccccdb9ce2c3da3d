#ifndef IMD_DPI_H
#define IMD_DPI_H

#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

// Byte strings go through one staging buffer: clear it, push the bytes,
// then call the function that consumes them. Results of a walk or a naive
// scan are read back one at a time with imd_dpi_result.
void          imd_dpi_bytes_clear(void);
void          imd_dpi_bytes_push(unsigned char value);
int           imd_dpi_bytes_len(void);
unsigned char imd_dpi_bytes_get(int index);

int  imd_dpi_image_new(void);
void imd_dpi_image_free(int handle);
int  imd_dpi_image_add(int handle, int rule);
int  imd_dpi_image_build(int handle);
int  imd_dpi_image_set_paths(int handle, int on);
// Lines of the built image: 0 bitmap nodes, 1 path nodes, 2 match lists
int  imd_dpi_image_set_layout(int handle, int leaves, int implicit);
int  imd_dpi_image_count(int handle, int what);
int  imd_dpi_image_nodes(int handle);
int  imd_dpi_image_lines(int handle);
int  imd_dpi_image_line(int handle, int line, svBitVecVal *data);
int  imd_dpi_image_state(int handle, int start_line, int start_pos, int *line, int *pos,
                         int *depth);
int  imd_dpi_image_corrupt(int handle, int kind, int seed);
int  imd_dpi_image_corrupt_deep(int handle, int seed);
int  imd_dpi_image_walk(int handle, int limit, int start_line, int start_pos, int start_depth,
                        int own_lo, int own_hi, int *malformed, int *reads,
                        int *final_line, int *final_pos, int *final_depth);
// Of the last walk: 0 deepest state, 1 misses at depth 63 or 64, 2 failure
// reads, 3 bytes consumed inside path nodes
int  imd_dpi_walk_stat(int which);

int  imd_dpi_naive_new(void);
void imd_dpi_naive_free(int handle);
int  imd_dpi_naive_add(int handle, int rule);
int  imd_dpi_naive_scan(int handle, int own_lo, int own_hi);

void imd_dpi_result(int index, int *rule, int *end);

#ifdef __cplusplus
}
#endif

#endif
