#ifndef IMD_MODEL_H
#define IMD_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

// STATUS AND RESULT CODES, as in imd_pkg
enum {
  IMD_ST_OK = 0,
  IMD_ST_NO_BUFFER = 1,
  IMD_ST_BAD_KEEP = 2,
  IMD_ST_TOO_LONG = 3,
  IMD_ST_TENANT_OFF = 4,
  IMD_ST_NOT_OWNER = 5,
  IMD_ST_NOT_OPEN = 6,
  IMD_ST_FLOW_QUOTA = 7,
  IMD_ST_IMAGE_ERR = 8,
  IMD_ST_NO_IMAGE = 9
};

enum {
  IMD_CMD_OK = 0,
  IMD_CMD_SLOT_BUSY = 1,
  IMD_CMD_OVERLAP = 2,
  IMD_CMD_BAD_REGION = 3,
  IMD_CMD_DMA_ERR = 4,
  IMD_CMD_BAD_HEADER = 5,
  IMD_CMD_NOT_READY = 6,
  IMD_CMD_BAD_OP = 7,
  IMD_CMD_RESET_BUSY = 8
};

enum {
  IMD_SLOT_FREE = 0,
  IMD_SLOT_LOADING = 1,
  IMD_SLOT_READY = 2,
  IMD_SLOT_ACTIVE = 3,
  IMD_SLOT_DRAINING = 4,
  IMD_SLOT_FAILED = 5
};

enum {
  IMD_FLAG_OPEN = 1 << 0,
  IMD_FLAG_CLOSE = 1 << 1,
  IMD_FLAG_GAP = 1 << 2,
  IMD_FLAG_TRUNC = 1 << 3,
  IMD_FLAG_RING_ERR = 1 << 4,
  IMD_FLAG_MIGRATE = 1 << 5,
  IMD_FLAG_RESET = 1 << 6
};

#define IMD_MAX_TENANTS 64
#define IMD_MAX_FLOWS 16384

// One expected report
typedef struct {
  uint32_t rule;
  uint32_t offset;  // flow offset of the match's last byte
  int piece;        // scan piece k, or IMD_PIECE_BRIDGE
  int rank;         // position in the segment's scan order
} imd_report_t;

#define IMD_PIECE_BRIDGE (-1)
#define IMD_PIECES_MAX 32

// Expected outcome of one segment
typedef struct {
  int rec_vld;      // a completion record will be emitted
  int tenant;
  int flow;
  int seq;
  int len;
  int rec_len;      // record length field, saturating
  int status;
  int flags;        // open, close and gap
  int unrec;
  int exact;        // report list is exact, else an upper bound
  int gap_made;     // the segment broke its flow's chain
  int slot;         // image slot the segment counts on
  int slot_vld;
  int old_slot;     // a migrating segment also counts on its old slot
  int old_vld;
  uint32_t seg_off;
  int instance;     // counts the opens of the flow
  int rgen;         // tenant resets before the segment, modulo 256
  int n_reports;
  imd_report_t *reports;
  uint32_t reads;   // node and list lines the segment's pieces read
  // Reads of each piece: scan piece k at k, the state piece after the scan
  // pieces, the bridge piece in bridge_reads
  uint32_t piece_reads[IMD_PIECES_MAX];
  uint32_t bridge_reads;
  int pieces;       // piece records: scan, state and bridge pieces
} imd_outcome_t;

// MODEL CONFIGURATION
// Registers start at their reset values
void imd_model_init(int num_tenants, int num_flows, int num_records, int rm_lines, int seg_limit);
void imd_model_global(int enable, int rec_shared);
void imd_model_tenant(int tenant, int enable, int trunc, int flow_max, int rec_floor, int rec_cap);
void imd_model_epoch_width(int width);
// Piece admission by floors, caps and the pool, off after init. The
// testbench gives back the piece records that the design returns.
void imd_model_pieces(int enable, int piece_shared);
void imd_model_piece_limits(int tenant, int piece_floor, int piece_cap);
void imd_model_piece_return(int tenant, int count);
// Whether a piece record can be granted for the tenant's next bridge
// pieces, 1 after init
void imd_model_bridge_grant(int tenant, int grant);

// HOST MEMORY
void imd_host_clear(void);
void imd_host_write_bytes(uint64_t addr, const uint8_t *data, int len);
void imd_host_read_bytes(uint64_t addr, uint8_t *data, int len);

// IMAGE COMMANDS
int imd_model_load(int tenant, int slot, uint64_t host_addr, int base, int limit, int dma_err);
int imd_model_activate(int tenant, int slot);
int imd_model_attach(int tenant, int slot, int src_tenant, int src_slot);
int imd_model_drain(int tenant, int slot);
// Result of a tenant reset, which changes nothing when it is refused
int imd_model_reset_tenant(int tenant);
int imd_model_slot_state(int tenant, int slot);
int imd_model_stopped(int tenant);

// Segments of the tenant taken from the stream
uint32_t imd_model_segments(int tenant);

// The last beat of the record of a segment admitted at generation rgen
// was taken, or the segment was refused without a record after all
void imd_model_record_left(int tenant, int rgen);
// Segments of the tenant in flight in one half of the generation range
int imd_model_in_flight(int tenant, int half);

// RING CREDIT
void imd_model_ring(int tenant, int log2);
// A write access to RegTRingTail, which also ends the hold after a reset
void imd_model_tail_write(int tenant, int tail);
// The value of a write that a reset after it overrides, so the hold stays
void imd_model_tail_value(int tenant, int tail);
// Entries the ring takes at the given head, 0 while it is held
int imd_model_ring_credit(int tenant, int head);
int imd_model_ring_held(int tenant);

// Record of a segment admitted at generation rgen and emitted now, of whose
// total reports `written` reached the ring before any later reset. Returns
// the reset flag of the record and sets *dropped to the reports it counts
// as dropped for the reset, or to -1 when no reset came after admission.
int imd_model_reset_record(int tenant, int rgen, int total, int written, int *dropped);

// SEGMENTS ACROSS A TENANT RESET
// Cycles are counted from the first one that ends with rst_ni high. The
// reset takes effect at the end of cycle `reset`, and the segment's last
// beat is taken in cycle `last`. Slack is how many cycles later the last
// beat could come with the flow store still taking the header before the
// reset (0 for the last such cycle, -1 for the first cycle after them).
long long imd_model_late_slack(long long last, int len, long long reset);
// 1 when the flow store takes the header after the reset, 0 before it, and
// -1 when it may do either because other segments were in flight
int imd_model_late_header(long long last, int len, long long reset, int alone);
// Status of a segment of before the reset whose header the flow store
// takes after it, from its status without the reset. Clears the flags that
// only a scanned segment carries when it is refused, and opens the flow of
// a segment with open in the new generation.
int imd_model_late_segment(int tenant, int flow, int instance, int status, int *flags);

// SEGMENTS
// keep_beat is the first beat with an unpacked TKEEP and nobuf_beat the beat
// whose block cannot be granted (one past the last beat for piece records).
// Either is -1 when the segment has none.
const imd_outcome_t *imd_model_segment(int tenant, int flow, int open, int close,
                                       const uint8_t *data, int len, int keep_beat,
                                       int nobuf_beat);
// The outcome of the last segment scanned again from the root, as the block
// scans it when its flow's member before it was refused at a time the model
// could not predict. The flow's state is left as it is, which is right for
// segments of 64 bytes or more, whose final state does not depend on where
// the walk started.
const imd_outcome_t *imd_model_rescan_root(const uint8_t *data);
void imd_model_retire(int tenant, int slot, int slot_vld, int old_slot, int old_vld);


#ifdef __cplusplus
}
#endif

#endif
