// Shared configuration, message and record types of the Imaichi-DPI scan engine.
package imd_pkg;

  // CONFIGURATION
  typedef struct packed {
    int unsigned NumLanes;       // matcher lanes
    int unsigned NumCtx;         // contexts per lane
    int unsigned NumBanks;       // rule-memory banks, two halves each
    int unsigned NumTenants;
    int unsigned NumFlows;
    int unsigned NumBlocks;      // 64-byte segment-buffer blocks
    int unsigned NumRecords;     // segment records
    int unsigned NumPieces;      // piece records in the scheduler
    int unsigned RptQueueDepth;  // report entries per tenant
    int unsigned MaxSegBytes;    // longest accepted segment
    int unsigned GenW;           // tenant generation in flow contexts
    int unsigned EpochW;         // image epoch in flow contexts and slots
  } imd_cfg_t;

  localparam imd_cfg_t ImdCfgFull = '{
    NumLanes:      16,
    NumCtx:        12,
    NumBanks:      16,
    NumTenants:    64,
    NumFlows:      16384,
    NumBlocks:     1024,
    NumRecords:    1024,
    NumPieces:     1024,
    RptQueueDepth: 32,
    MaxSegBytes:   9216,
    GenW:          8,
    EpochW:        8
  };

  localparam imd_cfg_t ImdCfgSmall = '{
    NumLanes:      4,
    NumCtx:        12,
    NumBanks:      4,
    NumTenants:    8,
    NumFlows:      1024,
    NumBlocks:     256,
    NumRecords:    256,
    NumPieces:     256,
    RptQueueDepth: 32,
    MaxSegBytes:   9216,
    GenW:          8,
    EpochW:        8
  };

  // Build-wide default, the reduced configuration under IMD_SMALL
`ifdef IMD_SMALL
  localparam imd_cfg_t ImdCfg = ImdCfgSmall;
`else
  localparam imd_cfg_t ImdCfg = ImdCfgFull;
`endif

  // FIXED FIELD WIDTHS
  // Every message uses the full-size widths. A reduced build leaves the
  // upper values unused.
  localparam int unsigned TenantW = 6;
  localparam int unsigned FlowW   = 14;
  localparam int unsigned LineW   = 13;   // rule-memory line index
  localparam int unsigned RmHalfW = 5;    // rule-memory bank half
  localparam int unsigned BlockW  = 10;
  localparam int unsigned ChunkW  = 11;   // 32-byte chunk of the segment buffer
  localparam int unsigned RecW    = 10;
  localparam int unsigned PieceW  = 10;
  localparam int unsigned SeqW    = 16;
  localparam int unsigned RgenW   = 8;    // tenant resets seen at admission, modulo 256
  localparam int unsigned RuleW   = 20;
  localparam int unsigned OffW    = 32;
  localparam int unsigned DepthW  = 7;
  localparam int unsigned PosW    = 6;
  localparam int unsigned LenW    = 14;
  localparam int unsigned RecLenW = 16;   // record length, saturating
  localparam int unsigned LaneW   = 4;
  localparam int unsigned CtxW    = 4;
  localparam int unsigned SlotW   = 1;
  localparam int unsigned CountW  = 32;   // report and drop counts per segment
  localparam int unsigned UnrecW  = 12;
  localparam int unsigned RptCntW = 32;   // per-tenant running report counts

  localparam int unsigned LineBits      = 512;
  localparam int unsigned PieceBytes    = 512;
  localparam int unsigned OverlapBytes  = 63;
  localparam int unsigned StateThreshold = 1024;  // segments longer than this get a state piece
  localparam int unsigned BridgeMin     = 64;    // shortest segment with a bridge piece
  localparam int unsigned MaxPieceBlocks = 9;
  localparam int unsigned MaxDepth      = 64;
  localparam int unsigned IdsPerLine    = 8;
  localparam int unsigned InlineIds     = 8;
  localparam int unsigned MaxListLines  = 256;  // match-list lines read per output
  localparam int unsigned RootLine      = 1;    // relative line of the root node
  localparam int unsigned CandPerLane   = 4;    // rule-memory requests offered per lane and cycle

  typedef logic [TenantW-1:0] tenant_t;
  typedef logic [FlowW-1:0]   flow_t;
  typedef logic [LineW-1:0]   line_t;
  typedef logic [BlockW-1:0]  block_t;
  typedef logic [ChunkW-1:0]  chunk_t;
  typedef logic [RecW-1:0]    rec_t;
  typedef logic [SeqW-1:0]    seq_t;
  typedef logic [RgenW-1:0]   rgen_t;
  typedef logic [RuleW-1:0]   rule_t;
  typedef logic [OffW-1:0]    off_t;
  typedef logic [LenW-1:0]    len_t;
  typedef logic [RecLenW-1:0] rec_len_t;
  typedef logic [CtxW-1:0]    ctx_t;
  typedef logic [CountW-1:0]  count_t;
  typedef logic [RptCntW-1:0] rptcnt_t;

  // STATUS CODES
  typedef enum logic [3:0] {
    StOk        = 4'd0,
    StNoBuffer  = 4'd1,   // no buffer block, refused midway
    StBadKeep   = 4'd2,   // TKEEP not packed from byte 0
    StTooLong   = 4'd3,   // over MaxSegBytes
    StTenantOff = 4'd4,   // tenant disabled or out of the configured range
    StNotOwner  = 4'd5,   // flow is open for another tenant
    StNotOpen   = 4'd6,   // flow not open and no open flag
    StFlowQuota = 4'd7,   // open refused by the tenant's flow maximum
    StImageErr  = 4'd8,   // tenant stopped by a malformed image
    StNoImage   = 4'd9    // tenant has no active image
  } status_e;

  // Completion flags
  localparam int unsigned FlagOpen    = 0;
  localparam int unsigned FlagClose   = 1;
  localparam int unsigned FlagGap     = 2;   // scanned from the root after a gap
  localparam int unsigned FlagTrunc   = 3;   // reports were dropped in truncate mode
  localparam int unsigned FlagRingErr = 4;   // ring disabled by a write error
  localparam int unsigned FlagMigrate = 5;
  localparam int unsigned FlagReset   = 6;   // segment of before a tenant reset

  // AUTOMATON STATE
  typedef struct packed {
    line_t               line;   // relative line of the state's node
    logic [PosW-1:0]     pos;    // position in a path-compressed node, 0 otherwise
    logic [DepthW-1:0]   depth;
  } ac_state_t;

  localparam ac_state_t RootState = '{line: line_t'(RootLine), pos: '0, depth: '0};

  // IMAGE LINES
  typedef enum logic [3:0] {
    LineInvalid = 4'd0,
    LineBitmap  = 4'd1,
    LinePath    = 4'd2,
    LineList    = 4'd3,
    LineHeader  = 4'd4
  } line_type_e;

  localparam logic [31:0] ImageMagic   = 32'h494D_4431;  // "IMD1"
  localparam logic [7:0]  ImageVersion = 8'd2;

  // Bitmap node, one 512-bit line
  typedef struct packed {
    logic [255:0]                    bitmap;     // child present per byte value
    logic [31:0]                     rsvd3;
    logic [InlineIds-1:0][RuleW-1:0] ids;        // inline rule IDs, entry 0 in the low bits
    logic                            list_vld;
    logic [1:0]                      rsvd2;
    line_t                           list;       // first match-list line
    logic [2:0]                      rsvd1;
    line_t                           fail;       // failure pointer
    logic [2:0]                      rsvd0;
    line_t                           child;      // child base
    logic [3:0]                      n_inline;   // inline IDs in use
    logic                            out;        // state has output
    logic [DepthW-1:0]               depth;
    line_type_e                      kind;
  } bitmap_node_t;

  // Path-compressed node, one 512-bit line
  localparam int unsigned PathStates = 42;  // states with a goto
  localparam int unsigned PathSlots  = 3;

  typedef enum logic [1:0] {
    FailRoot   = 2'd0,
    FailDepth1 = 2'd1,   // depth-1 node of the consumed byte
    FailPtr    = 2'd2,   // failure slot
    FailBad    = 2'd3
  } fail_code_e;

  typedef enum logic [2:0] {
    SlotEmpty = 3'd0,    // or a later slot of a run of IDs
    SlotFail  = 3'd1,
    SlotList  = 3'd2,
    SlotIds1  = 3'd3,    // runs of one to three inline rule IDs
    SlotIds2  = 3'd4,
    SlotIds3  = 3'd5
  } slot_tag_e;

  typedef struct packed {
    logic [RuleW-1:0] value;  // line in the low LineW bits, or a rule ID
    logic [5:0]       state;
    slot_tag_e        tag;
  } path_slot_t;

  typedef struct packed {
    logic [PathStates-1:0][7:0]      bytes;   // byte_i, goto of s_i
    logic [4:0]                      rsvd1;
    path_slot_t [PathSlots-1:0]      slot;
    logic                            rsvd0;
    logic [PathStates:0]             out;     // s_0 to s_n
    logic [7:0]                      lead;    // byte of the goto into s_0
    line_t                           next;    // line reached from s_(n-1)
    logic                            fdepth1; // a state without a failure slot fails to depth 1
    logic                            leaf;    // the line holds the leaf s_n
    logic [5:0]                      n;       // states with a goto, 1 to PathStates
    logic [DepthW-1:0]               depth;   // depth of s_0
    line_type_e                      kind;
  } path_node_t;

  // Output of a path state as its slots give it
  typedef struct packed {
    logic                            implicit;  // the output of the depth-1 node of its last byte
    logic                            list_vld;
    line_t                           list;
    logic [1:0]                      n_ids;
    logic [PathSlots-1:0][RuleW-1:0] ids;
  } path_out_t;

  // Next step of a lane context
  typedef enum logic [2:0] {
    StepRootLoad,
    StepStart,
    StepGoto,
    StepFail,
    StepRoot,
    StepPath,    // on a chain, cached path line
    StepEnd
  } lane_step_e;

  // Match-list line
  typedef struct packed {
    logic [287:0]                     rsvd2;
    logic [IdsPerLine-1:0][RuleW-1:0] ids;
    logic [25:0]                      rsvd1;
    logic [5:0]                       cont;       // further lines of this pattern's list
    logic                             next_vld;
    logic [1:0]                       rsvd0;
    line_t                            next;       // continuation or dictionary-suffix link
    logic [3:0]                       n_ids;      // 1 to IdsPerLine
    logic                             rsvdf;
    logic [DepthW-1:0]                depth;      // length of the pattern whose IDs it holds
    line_type_e                       kind;
  } list_line_t;

  // Header line, relative line 0
  typedef struct packed {
    logic [391:0] rsvd2;
    logic [31:0]  n_patterns;
    logic [15:0]  rsvd1;
    logic [15:0]  n_lines;      // image length in lines, header included
    logic [7:0]   rsvd0;
    logic [7:0]   version;
    logic [31:0]  magic;
    logic [3:0]   rsvdk;
    line_type_e   kind;
  } header_line_t;

  // PIECES
  typedef enum logic [1:0] {
    PieceScan   = 2'd0,
    PieceState  = 2'd1,
    PieceBridge = 2'd2
  } piece_kind_e;

  typedef struct packed {
    tenant_t                          tenant;
    flow_t                            flow;
    rec_t                             rec;
    seq_t                             seq;
    rgen_t                            rgen;       // reset generation at admission
    piece_kind_e                      kind;
    logic [4:0]                       index;      // scan piece index
    logic                             dep;        // starts from the flow's state
    logic                             final_st;   // end state is the segment's final state
    len_t                             first;      // first byte, segment relative
    len_t                             last;       // one past the last byte
    len_t                             own;        // first owned end offset
    logic [3:0]                       n_blocks;
    block_t [MaxPieceBlocks-1:0]      blocks;     // blocks[0] holds byte 64*(first/64)
    // filled by the flow context store
    logic [SlotW-1:0]                 slot;
    off_t                             seg_off;    // flow offset of segment byte 0
    ac_state_t                        start;
    logic                             gap;
  } piece_t;

  // Segment header, ingress to flow store, ahead of its pieces
  typedef struct packed {
    tenant_t           tenant;
    flow_t             flow;
    logic              open;
    logic              close;
    off_t              len;        // TKEEP bits set over all beats, modulo 2^32
    status_e           status;     // StOk or the ingress refusal
    logic              rec_vld;
    rec_t              rec;
    seq_t              seq;
    rgen_t             rgen;       // reset generation at admission
    logic [UnrecW-1:0] unrec;      // refused without a record since the last record
    logic [4:0]        n_pieces;   // pieces that follow on the piece channel
    block_t            block0;
  } seg_hdr_t;

  // Block-0 reference of a segment that does not migrate, flow store to ingress
  typedef struct packed {
    tenant_t tenant;
    block_t  block0;
  } bridge_rel_t;

  // Piece to the scheduler
  typedef struct packed {
    piece_t  piece;
    logic    park;      // wait for the state hand-off of rec
  } sched_piece_t;

  // Slot count event inside the flow store
  typedef struct packed {
    tenant_t          tenant;
    logic [SlotW-1:0] slot;
    logic             inc;       // 1 pins, 0 unpins
  } pin_evt_t;

  // Piece fields the flow store decides for a segment, header op to stamping
  typedef struct packed {
    logic             refused;   // store refused the segment, its pieces are emptied
    logic             migrate;   // add a bridge piece on old_slot, scan piece 0 from the root
    logic [SlotW-1:0] old_slot;
    logic [SlotW-1:0] slot;
    off_t             seg_off;
    ac_state_t        start;
    logic             gap;
    logic             park;
    logic [4:0]       n_pieces;  // pieces from ingress, the bridge piece not counted
    tenant_t          tenant;    // for the bridge piece
    flow_t            flow;
    rec_t             rec;
    seq_t             seq;
    rgen_t            rgen;
    block_t           block0;
  } seg_stamp_t;

  // Final-state hand-off, flow store to scheduler
  typedef struct packed {
    tenant_t   tenant;
    rec_t      rec;         // the parked piece's record
    ac_state_t state;
    logic      gap;         // predecessor lost, start from the root
    logic      discard;     // tenant stopped, discard the parked piece
  } state_go_t;

  // Record creation, flow store to completion unit
  typedef struct packed {
    rec_t              rec;
    tenant_t           tenant;
    flow_t             flow;
    seq_t              seq;
    rgen_t             rgen;         // reset generation at admission
    rec_len_t          len;          // saturates at 65,535
    status_e           status;
    logic [7:0]        flags;
    logic [4:0]        n_pieces;
    logic              need_state;   // wait for the flow store's state_done
    logic [UnrecW-1:0] unrec;
    logic [SlotW-1:0]  slot;         // image slot the segment counts on
    logic              slot_vld;     // segment holds a count on slot
  } rec_create_t;

  // LANE INTERFACES
  typedef struct packed {
    piece_t  piece;
    line_t   base;      // image region base, absolute line
    line_t   limit;     // region length in lines
    logic    trunc;     // tenant in truncate mode
  } dispatch_t;

  // Rule-memory read request, one per candidate
  typedef struct packed {
    logic    valid;
    ctx_t    ctx;
    line_t   line;      // relative to base
    line_t   base;
    line_t   limit;
    tenant_t tenant;
    logic [RmHalfW-1:0] half;  // bank half of base + line
  } rm_req_t;

  typedef struct packed {
    logic                valid;
    ctx_t                ctx;
    logic                err;     // out of region, no read performed
    logic [LineBits-1:0] data;
  } rm_rsp_t;

  // Image load write
  typedef struct packed {
    line_t               line;    // absolute
    logic [LineBits-1:0] data;
  } rm_wr_t;

  typedef struct packed {
    chunk_t  chunk;
    ctx_t    ctx;
    logic    sel;       // which half of the context's window
  } fetch_req_t;

  typedef struct packed {
    ctx_t          ctx;
    logic          sel;
    logic [255:0]  data;
  } fetch_rsp_t;

  typedef enum logic {
    RptEntry  = 1'b0,
    RptMarker = 1'b1
  } rpt_kind_e;

  // Report or piece-end marker from a lane
  typedef struct packed {
    rpt_kind_e kind;
    tenant_t   tenant;
    rec_t      rec;
    flow_t     flow;
    seq_t      seq;
    rule_t     rule;
    off_t      offset;      // flow offset of the match's last byte
    count_t    n_reports;   // marker: reports of the piece
    count_t    n_drops;     // marker: reports dropped in the lane
    logic      trunc;       // marker: one of them for a hold in truncate mode
    status_e   status;      // marker: StOk or StImageErr
  } lane_rpt_t;

  typedef struct packed {
    tenant_t   tenant;
    rec_t      rec;
    flow_t     flow;
    ac_state_t state;
    logic      ok;          // false when the piece was discarded
  } fstate_t;

  typedef struct packed {
    tenant_t     tenant;
    logic [8:0]  reads;     // node reads since the last charge
    logic        ctx_free;  // piece ended, context released
  } charge_t;

  // REPORT PATH, COMPLETION
  typedef struct packed {
    rec_t      rec;
    tenant_t   tenant;
    count_t    n_reports;
    count_t    n_drops;
    logic      trunc;
    status_e   status;
    rptcnt_t   snapshot;    // tenant's enqueued-report count after the piece
  } piece_end_t;

  // Queued report dropped by a ring error, a disabled ring or a tenant reset
  typedef struct packed {
    rec_t      rec;
    tenant_t   tenant;
    logic      fail;        // from a failed burst, otherwise from a discard
  } rpt_drop_t;

  // 16-byte ring entry
  typedef struct packed {
    logic [15:0] rsvd3;
    seq_t        seq;
    off_t        offset;
    logic [17:0] rsvd1;
    flow_t       flow;
    logic [11:0] rsvd0;
    rule_t       rule;
  } ring_entry_t;

  // Completion record, beats 0, 1 and 2
  typedef struct packed {
    logic [UnrecW-1:0] unrec;
    logic [7:0]        flags;
    status_e           status;
    logic [1:0]        rsvd1;
    flow_t             flow;
    logic [1:0]        rsvd0;
    tenant_t           tenant;
    seq_t              seq;
  } cpl_beat0_t;

  typedef struct packed {
    count_t n_drops;
    count_t n_reports;
  } cpl_beat1_t;

  typedef struct packed {
    logic [31:0] rsvd;
    logic [15:0] head;
    logic [15:0] len;
  } cpl_beat2_t;

  // DMA
  typedef struct packed {
    tenant_t     tenant;
    logic [63:0] addr;
    logic [3:0]  len;       // beats minus one
  } dma_wr_req_t;

  typedef struct packed {
    tenant_t     tenant;
    logic [4:0]  beats;
    logic        err;
  } dma_wr_done_t;

  typedef struct packed {
    logic [63:0] addr;
    logic [3:0]  len;       // beats minus one
  } dma_rd_req_t;

  typedef struct packed {
    logic [127:0] data;
    logic         last;
    logic         err;
  } dma_rd_data_t;

  // REGISTERS
  typedef struct packed {
    logic        enable;
    logic        trunc;          // truncate mode, else stall
    logic        ring_en;
    logic [15:0] read_quantum;
    logic [7:0]  rpt_quantum;
    logic [7:0]  ctx_min;
    logic [7:0]  ctx_max;
    logic [10:0] blk_floor;
    logic [10:0] blk_cap;
    logic [10:0] rec_floor;
    logic [10:0] rec_cap;
    logic [10:0] piece_floor;
    logic [10:0] piece_cap;
    logic [14:0] flow_max;
    logic [63:0] ring_base;
    logic [3:0]  ring_log2;      // ring entries = 2**ring_log2
    logic [15:0] ring_tail;
  } tenant_cfg_t;

  typedef struct packed {
    logic        enable;
    logic [10:0] blk_shared;
    logic [10:0] rec_shared;
    logic [10:0] piece_shared;
  } global_cfg_t;

  typedef enum logic [2:0] {
    CmdNone     = 3'd0,
    CmdLoad     = 3'd1,
    CmdActivate = 3'd2,
    CmdAttach   = 3'd3,
    CmdDrain    = 3'd4,
    CmdReset    = 3'd5
  } cmd_op_e;

  typedef struct packed {
    cmd_op_e     op;
    tenant_t     tenant;
    logic        slot;
    tenant_t     src_tenant;    // attach source
    logic        src_slot;
    logic [63:0] host_addr;     // load source, 64-byte aligned
    line_t       base;          // region base, absolute line
    line_t       limit;         // region length in lines
  } cmd_t;

  typedef enum logic [3:0] {
    CmdOk         = 4'd0,
    CmdSlotBusy   = 4'd1,
    CmdOverlap    = 4'd2,
    CmdBadRegion  = 4'd3,
    CmdDmaErr     = 4'd4,
    CmdBadHeader  = 4'd5,
    CmdNotReady   = 4'd6,
    CmdBadOp      = 4'd7,
    CmdResetBusy  = 4'd8
  } cmd_result_e;

  typedef enum logic [2:0] {
    SlotFree     = 3'd0,
    SlotLoading  = 3'd1,
    SlotReady    = 3'd2,
    SlotActive   = 3'd3,
    SlotDraining = 3'd4,
    SlotFailed   = 3'd5
  } slot_state_e;

  typedef struct packed {
    slot_state_e state;
    logic [7:0]  epoch;
    logic [15:0] count;    // pinned flows and unretired segments, saturating
    line_t       base;
    line_t       limit;
  } slot_info_t;

  // Interrupt causes
  localparam int unsigned IrqCmdDone  = 0;
  localparam int unsigned IrqStopped  = 1;
  localparam int unsigned IrqRingErr  = 2;
  localparam int unsigned IrqSlotFree = 3;

  // EXTERNAL PORT STRUCTS
  typedef struct packed {
    tenant_t tenant;
    flow_t   flow;
    logic    open;
    logic    close;
  } seg_user_t;

  typedef struct packed {
    logic         tvalid;
    logic [127:0] tdata;
    logic [15:0]  tkeep;
    logic         tlast;
    seg_user_t    tuser;
  } seg_req_t;

  typedef struct packed {
    logic tready;
  } seg_rsp_t;

  typedef struct packed {
    logic        tvalid;
    logic [63:0] tdata;
    logic        tlast;
  } cpl_req_t;

  typedef struct packed {
    logic tready;
  } cpl_rsp_t;

  localparam int unsigned AxiIdW = 4;

  typedef struct packed {
    logic [AxiIdW-1:0] id;
    logic [63:0]       addr;
    logic [7:0]        len;
    logic [2:0]        size;
    logic [1:0]        burst;
    logic [3:0]        cache;
    logic [2:0]        prot;
  } axi_ax_t;

  typedef struct packed {
    logic [127:0] data;
    logic [15:0]  strb;
    logic         last;
  } axi_w_t;

  typedef struct packed {
    logic [AxiIdW-1:0] id;
    logic [1:0]        resp;
  } axi_b_t;

  typedef struct packed {
    logic [AxiIdW-1:0] id;
    logic [127:0]      data;
    logic [1:0]        resp;
    logic              last;
  } axi_r_t;

  typedef struct packed {
    axi_ax_t aw;
    logic    aw_valid;
    axi_w_t  w;
    logic    w_valid;
    logic    b_ready;
    axi_ax_t ar;
    logic    ar_valid;
    logic    r_ready;
  } axi_req_t;

  typedef struct packed {
    logic    aw_ready;
    logic    w_ready;
    axi_b_t  b;
    logic    b_valid;
    logic    ar_ready;
    axi_r_t  r;
    logic    r_valid;
  } axi_rsp_t;

  localparam logic [AxiIdW-1:0] AxiIdRing  = 4'd0;
  localparam logic [AxiIdW-1:0] AxiIdImage = 4'd1;
  localparam int unsigned AxiMaxWrOut = 8;
  localparam int unsigned AxiMaxRdOut = 4;

  typedef struct packed {
    logic        psel;
    logic        penable;
    logic        pwrite;
    logic [15:0] paddr;
    logic [31:0] pwdata;
    logic [3:0]  pstrb;
    logic [2:0]  pprot;
  } apb_req_t;

  typedef struct packed {
    logic        pready;
    logic [31:0] prdata;
    logic        pslverr;
  } apb_rsp_t;

  // REGISTER MAP, byte addresses
  localparam logic [15:0] RegId         = 16'h0000;
  localparam logic [15:0] RegCfg0       = 16'h0004;
  localparam logic [15:0] RegCfg1       = 16'h0008;
  localparam logic [15:0] RegStatus     = 16'h000C;
  localparam logic [15:0] RegCtrl       = 16'h0010;
  localparam logic [15:0] RegIrqStatus  = 16'h0014;
  localparam logic [15:0] RegIrqEnable  = 16'h0018;
  localparam logic [15:0] RegBlkShared  = 16'h0020;
  localparam logic [15:0] RegRecShared  = 16'h0024;
  localparam logic [15:0] RegPieceShared = 16'h0028;
  localparam logic [15:0] RegCmd        = 16'h0030;
  localparam logic [15:0] RegCmdHostLo  = 16'h0034;
  localparam logic [15:0] RegCmdHostHi  = 16'h0038;
  localparam logic [15:0] RegCmdRegion  = 16'h003C;
  localparam logic [15:0] RegCmdStatus  = 16'h0040;
  localparam logic [15:0] RegBadTenant  = 16'h0044;
  localparam logic [15:0] RegStoppedLo  = 16'h0048;
  localparam logic [15:0] RegStoppedHi  = 16'h004C;
  localparam logic [15:0] RegRingErrLo  = 16'h0050;
  localparam logic [15:0] RegRingErrHi  = 16'h0054;
  localparam logic [15:0] RegVersion    = 16'h0058;
  localparam logic [15:0] RegCfg2       = 16'h005C;
  localparam logic [15:0] RegCfg3       = 16'h0060;
  localparam int unsigned RegMapVersion = 2;

  localparam logic [15:0] RegTenantBase   = 16'h1000;
  localparam int unsigned RegTenantStride = 'h80;
  localparam logic [6:0] RegTCtrl        = 7'h00;
  localparam logic [6:0] RegTStatus      = 7'h04;
  localparam logic [6:0] RegTReadQuantum = 7'h08;
  localparam logic [6:0] RegTRptQuantum  = 7'h0C;
  localparam logic [6:0] RegTCtxLimits   = 7'h10;
  localparam logic [6:0] RegTBlkLimits   = 7'h14;
  localparam logic [6:0] RegTRecLimits   = 7'h18;
  localparam logic [6:0] RegTPieceLimits = 7'h1C;
  localparam logic [6:0] RegTFlowMax     = 7'h20;
  localparam logic [6:0] RegTRingBaseLo  = 7'h24;
  localparam logic [6:0] RegTRingBaseHi  = 7'h28;
  localparam logic [6:0] RegTRingSize    = 7'h2C;
  localparam logic [6:0] RegTRingTail    = 7'h30;
  localparam logic [6:0] RegTRingHead    = 7'h34;
  localparam logic [6:0] RegTSlot0       = 7'h38;
  localparam logic [6:0] RegTSlot1       = 7'h3C;
  localparam logic [6:0] RegTSlotRegion0 = 7'h40;
  localparam logic [6:0] RegTSlotRegion1 = 7'h44;

  // Counter page: counter k of tenant t at RegCntBase + RegCntStride t + 8 k,
  // low word first
  localparam logic [15:0] RegCntBase     = 16'h4000;
  localparam int unsigned RegCntStride   = 'h100;
  localparam int unsigned RegCntW        = 64;
  localparam int unsigned RegCntNum      = 21;
  localparam logic [7:0] RegCntSegs      = 8'h00;
  localparam logic [7:0] RegCntPieces    = 8'h08;
  localparam logic [7:0] RegCntReads     = 8'h10;
  localparam logic [7:0] RegCntReports   = 8'h18;
  localparam logic [7:0] RegCntNoRecord  = 8'h20;
  localparam logic [7:0] RegCntBytes     = 8'h28;
  localparam logic [7:0] RegCntWritten   = 8'h30;
  localparam logic [7:0] RegCntDropped   = 8'h38;
  localparam logic [7:0] RegCntStatus0   = 8'h40;  // status s at RegCntStatus0 + 8 s
  localparam logic [7:0] RegCntStops     = 8'h90;
  localparam logic [7:0] RegCntLoads     = 8'h98;
  localparam logic [7:0] RegCntLoadErrs  = 8'hA0;

  // HELPERS
  function automatic int unsigned clog2_min1(int unsigned value);
    return (value > 1) ? $clog2(value) : 1;
  endfunction

endpackage
