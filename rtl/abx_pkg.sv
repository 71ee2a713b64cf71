package abx_pkg;

  // build defaults
  localparam int unsigned DefDestSlots = 64;
  localparam int unsigned DefCacheKb = 128;
  localparam int unsigned DefFeatOutstanding = 192;
  localparam int unsigned DefFeatPorts = 2;

  // fixed sizes
  localparam int unsigned NumRings = 4;
  localparam int unsigned NumJobs = 4;
  localparam int unsigned JobTagW = 2;
  localparam int unsigned MaxDestSlots = 128;
  localparam int unsigned SlotW = 7;
  localparam int unsigned MaxRobEntries = 1024;
  localparam int unsigned RobIdxW = 10;
  localparam int unsigned MaxFeatOutstanding = 256;
  localparam int unsigned FeatIdW = 8;
  localparam int unsigned DescIdW = 6;
  localparam int unsigned DescOutstanding = 64;
  localparam int unsigned OutIdW = 4;
  localparam int unsigned IndexLines = 64;
  localparam int unsigned PoolWords = 64;
  localparam int unsigned Lanes = 64;
  localparam int unsigned MaxRowLen = 1024;
  localparam int unsigned RowLenW = 11;
  localparam int unsigned RowBytesW = 13;
  localparam int unsigned DefSplitThreshold = 2048;
  localparam int unsigned AbortDrainCycles = 64;

  // bus widths
  localparam int unsigned AddrW = 48;
  localparam int unsigned LineBytes = 64;
  localparam int unsigned LineW = 512;
  localparam int unsigned DescDataW = 256;
  localparam int unsigned LiteAddrW = 12;
  localparam int unsigned LiteDataW = 32;
  localparam int unsigned LaneW = 32;

  typedef logic [AddrW-1:0] addr_t;
  typedef logic [JobTagW-1:0] job_tag_t;
  typedef logic [SlotW-1:0] slot_t;
  typedef logic [RobIdxW-1:0] rob_idx_t;
  typedef logic [LineW-1:0] line_t;
  typedef logic [31:0] node_t;
  typedef logic [31:0] edge_idx_t;
  typedef logic [LaneW-1:0] lane_t;

  // descriptor enums
  typedef enum logic [2:0] {
    OP_SUM  = 3'd0,
    OP_WSUM = 3'd1,
    OP_MEAN = 3'd2,
    OP_MAX  = 3'd3,
    OP_MIN  = 3'd4,
    OP_SAMPLE = 3'd5
  } op_e;

  typedef enum logic [1:0] {
    IN_FP32 = 2'd0,
    IN_BF16 = 2'd1,
    IN_INT8 = 2'd2
  } in_fmt_e;

  typedef enum logic [1:0] {
    OUT_FP32  = 2'd0,
    OUT_BF16  = 2'd1,
    OUT_INT32 = 2'd2
  } out_fmt_e;

  typedef enum logic [3:0] {
    STATUS_OK      = 4'd0,
    STATUS_INVALID = 4'd1,
    STATUS_ERROR   = 4'd2,
    STATUS_ABORTED = 4'd3
  } status_e;

  typedef enum logic [7:0] {
    ERR_NONE        = 8'd0,
    ERR_DESC_FETCH  = 8'd1,
    ERR_DESC_CHECK  = 8'd2,
    ERR_ROWPTR_READ = 8'd3,
    ERR_ROWPTR_BAD  = 8'd4,
    ERR_INDEX_READ  = 8'd5,
    ERR_WEIGHT_READ = 8'd6,
    ERR_INDEX_RANGE = 8'd7,
    ERR_FEAT_READ   = 8'd8,
    ERR_OUT_WRITE   = 8'd9,
    ERR_ABORT       = 8'd10
  } err_e;

  // descriptor check failure bits
  typedef enum int unsigned {
    BAD_ROW_LEN      = 0,
    BAD_OP           = 1,
    BAD_IN_FMT       = 2,
    BAD_OUT_FMT      = 3,
    BAD_FEAT_ALIGN   = 4,
    BAD_FEAT_FIT     = 5,
    BAD_FEAT_STRIDE  = 6,
    BAD_OUT_STRIDE   = 7,
    BAD_OUT_ALIGN    = 8,
    BAD_STREAM_ALIGN = 9,
    BAD_WFRAC        = 10,
    BAD_RESERVED     = 11,
    BAD_FANOUT       = 12,
    BAD_EXT_RESERVED = 13,
    BAD_EXT_RING     = 14,
    BAD_SAMPLE_OP    = 15
  } bad_bit_e;
  localparam int unsigned BadBits = 16;

  // descriptor, word 0 lowest
  typedef struct packed {
    logic [15:0]        rsvd15;
    logic [15:0]        out_base_hi;
    logic [31:0]        out_base_lo;
    logic [31:0]        feat_lines;
    logic [31:0]        feat_rows;
    logic [15:0]        rsvd11;
    logic [15:0]        feat_base_hi;
    logic [31:0]        feat_base_lo;
    logic [15:0]        out_stride;
    logic [15:0]        weight_base_hi;
    logic [31:0]        weight_base_lo;
    logic [15:0]        feat_stride;
    logic [15:0]        col_base_hi;
    logic [31:0]        col_base_lo;
    logic [3:0]         wfrac;
    logic [0:0]         rsvd5;
    logic [RowLenW-1:0] row_len;
    logic [15:0]        rowptr_base_hi;
    logic [31:0]        rowptr_base_lo;
    logic [31:0]        node_count;
    logic [31:0]        node_first;
    logic [31:0]        int8_scale;
    logic               ext;
    logic               fence;
    logic               invalidate;
    logic               irq_en;
    logic               bypass;
    logic               relu;
    logic [1:0]         out_fmt;
    logic [1:0]         rsvd0a;
    logic [1:0]         in_fmt;
    logic               rsvd0c;
    logic [2:0]         op;
    logic [15:0]        job_id;
  } desc_t;

  // extension slot of an extended descriptor. its mark (word 0 bit 31 and op 7) is
  // one that no descriptor of interface version 1.0 can carry.
  localparam int unsigned MaxFanout = 64;
  localparam logic [2:0] ExtMarkOp = 3'd7;

  typedef struct packed {
    logic [383:0] rsvd4;
    logic [31:0]  seed_hi;
    logic [31:0]  seed_lo;
    logic [16:0]  rsvd1b;
    logic [6:0]   fanout;
    logic [5:0]   rsvd1a;
    logic         replace;
    logic         sample;
    logic         mark;
    logic [11:0]  rsvd0b;
    logic [2:0]   mark_op;
    logic [15:0]  rsvd0a;
  } ext_desc_t;

  // decoded job context
  typedef struct packed {
    logic [15:0] job_id;
    logic [1:0] ring;
    logic [15:0] ring_index;
    logic [15:0] cpl_index;
    op_e op;
    in_fmt_e in_fmt;
    out_fmt_e out_fmt;
    logic relu;
    logic bypass;
    logic irq_en;
    logic [31:0] int8_scale;
    logic [3:0] wfrac;
    node_t node_first;
    node_t node_count;
    addr_t rowptr_base;
    addr_t col_base;
    addr_t weight_base;
    addr_t feat_base;
    logic [31:0] feat_rows;
    logic [15:0] feat_stride;
    logic [RowLenW-1:0] row_len;
    logic [RowBytesW-1:0] row_bytes;
    logic [1:0] elem_shift;
    logic [4:0] chunks;
    logic [5:0] row_slot;
    logic [3:0] rows_per_group;
    logic [3:0] partials;
    addr_t out_base;
    logic [15:0] out_stride;
    logic [RowBytesW-1:0] out_row_bytes;
    logic sampled;
    logic replace;
    logic [6:0] fanout;
    logic [63:0] seed;
    logic invalid;
    logic [BadBits-1:0] bad;
    logic fetch_error;
  } job_ctx_t;

  // job beat source
  typedef struct packed {
    job_tag_t tag;
    logic sampled;
  } job_src_t;

  // walker items
  typedef enum logic [1:0] {
    ITEM_NODE    = 2'd0,
    ITEM_ZERO    = 2'd1,
    ITEM_JOB_END = 2'd2
  } item_kind_e;

  // job edge range
  typedef struct packed {
    job_tag_t tag;
    edge_idx_t edge_first;
    edge_idx_t edge_end;
    logic weighted;
  } stream_open_t;

  // degree is d' for a node of a sampled job, and graph_degree its degree d in the graph
  typedef struct packed {
    item_kind_e kind;
    job_tag_t tag;
    slot_t slot;
    node_t node;
    logic [31:0] degree;
    logic [31:0] graph_degree;
    edge_idx_t edge_base;
    logic [31:0] seg_edges;
    logic [31:0] seg_pos;
    logic [31:0] zero_run;
    logic seg_first;
    logic seg_last;
    err_e err;
  } slot_item_t;

  // per-slot retire facts
  typedef struct packed {
    item_kind_e kind;
    job_tag_t tag;
    node_t node;
    logic [31:0] degree;
    logic [31:0] zero_run;
    logic seg_first;
    logic seg_last;
    err_e err;
  } slot_info_t;

  // edge beats to gather issue. lanes below split are in slot and the rest in
  // next_slot. lane_edge holds each lane's absolute edge number on beats of sampled
  // jobs and is 0 otherwise, and run holds the nodes of a degree-0 run on the
  // sampler's ITEM_ZERO beats.
  localparam int unsigned EdgesPerBeat = 4;

  typedef struct packed {
    item_kind_e kind;
    job_tag_t tag;
    slot_t slot;
    logic [31:0] pos;
    slot_t next_slot;
    logic [31:0] next_pos;
    logic [2:0] split;
    edge_idx_t edge_num;
    edge_idx_t [EdgesPerBeat-1:0] lane_edge;
    logic [2:0] count;
    logic [31:0] run;
    logic [EdgesPerBeat-1:0][31:0] index;
    logic [EdgesPerBeat-1:0][31:0] weight;
    logic first;
    logic last;
    err_e err;
  } edge_beat_t;

  // list records to writeback in dispatch order, with one place holder for every
  // job that is not a SAMPLE job.
  localparam int unsigned ListPicks = 2;

  typedef enum logic [1:0] {
    LIST_PICKS = 2'd0,
    LIST_ZERO  = 2'd1,
    LIST_END   = 2'd2,
    LIST_JOB   = 2'd3
  } list_kind_e;

  // node is the node, the first node of a run or the failing node. pos is the
  // position of the first pick within the node, so pos + picks is d' on the node's
  // last record. err on a picks record fails the node, and on the end record it is
  // the job's first error of gather issue or ERR_NONE.
  typedef struct packed {
    list_kind_e kind;
    job_tag_t tag;
    node_t node;
    logic [31:0] run;
    logic [6:0] pos;
    logic [1:0] picks;
    logic [ListPicks-1:0][31:0] index;
    logic last;
    err_e err;
    edge_idx_t err_edge;
  } list_rec_t;

  // reorder entry kinds
  typedef enum logic [1:0] {
    ENT_DATA   = 2'd0,
    ENT_MARKER = 2'd1
  } ent_kind_e;

  typedef struct packed {
    ent_kind_e kind;
    slot_t slot;
    logic [31:0] pos;
    logic [5:0] byte_lo;
    logic [6:0] byte_len;
    logic [RowBytesW-1:0] row_off;
    logic [31:0] weight;
    logic edge_first;
    logic edge_last;
    logic slot_last;
    edge_idx_t edge_num;
    err_e err;
  } rob_meta_t;

  // feature line request
  typedef struct packed {
    addr_t addr;
    rob_idx_t entry;
    job_tag_t tag;
  } line_req_t;

  // feature-port destinations
  localparam int unsigned FeatClients = 2;
  localparam int unsigned FeatDestW = RobIdxW + 1;
  localparam int unsigned CacheLanes = 4;
  localparam int unsigned CacheBanks = 8;

  typedef struct packed {
    addr_t addr;
    logic [FeatDestW-1:0] dest;
  } feat_req_t;

  typedef struct packed {
    logic [FeatDestW-1:0] dest;
    line_t data;
    logic err;
  } feat_rsp_t;

  // reorder buffer write
  typedef struct packed {
    rob_idx_t entry;
    line_t data;
    logic err;
  } rob_write_t;

  // retired entry
  localparam int unsigned RetireWidth = 8;
  localparam int unsigned RetireBytes = 128;

  typedef struct packed {
    rob_meta_t meta;
    slot_info_t info;
    line_t data;
    logic data_err;
  } retire_t;

  // 64-lane group to reduction
  typedef enum logic [1:0] {
    GRP_LONG   = 2'd0,
    GRP_SHORT  = 2'd1,
    GRP_MARKER = 2'd2
  } grp_kind_e;

  localparam int unsigned MaxRowsPerGroup = 8;

  typedef struct packed {
    grp_kind_e kind;
    slot_info_t info;
    logic [Lanes-1:0][LaneW-1:0] lanes;
    logic [Lanes-1:0] lane_valid;
    logic [31:0] group;
    logic [3:0] chunk;
    logic [MaxRowsPerGroup-1:0] row_valid;
    logic [MaxRowsPerGroup-1:0][31:0] weight;
    logic node_last;
    err_e err;
    edge_idx_t err_edge;
    logic [MaxRowsPerGroup-1:0] row_end;
    slot_info_t [MaxRowsPerGroup-1:0] row_info;
    err_e [MaxRowsPerGroup-1:0] row_err;
    edge_idx_t [MaxRowsPerGroup-1:0] row_err_edge;
    logic marker_tail;
  } lane_group_t;

  // finished node to normalization
  typedef struct packed {
    slot_info_t info;
    logic [5:0] pool_base;
    logic [5:0] lane_base;
    logic [3:0] partials_used;
    logic [6:0] release_words;
    err_e err;
    edge_idx_t err_edge;
  } node_result_t;

  // node results per cycle
  localparam int unsigned NodesPerBeat = 4;

  // output pieces to writeback
  typedef enum logic [1:0] {
    OUT_ROW     = 2'd0,
    OUT_JOB_END = 2'd1
  } out_kind_e;

  typedef struct packed {
    out_kind_e kind;
    job_tag_t tag;
    node_t node;
    logic [RowBytesW-1:0] row_off;
    logic [6:0] nbytes;
    line_t data;
    logic row_last;
    logic [1:0] extra_rows;
    status_e status;
    err_e err;
    node_t err_node;
    edge_idx_t err_edge;
  } out_piece_t;

  // completion record landed
  typedef struct packed {
    job_tag_t tag;
    logic record_ok;
    status_e status;
    err_e err;
    node_t err_node;
    edge_idx_t err_edge;
    logic [31:0] rows_written;
  } cpl_done_t;

  // descriptor-port clients
  localparam int unsigned DescClients = 5;
  localparam int unsigned ClientDesc = 0;
  localparam int unsigned ClientRowptr = 1;
  localparam int unsigned ClientIndex = 2;
  localparam int unsigned ClientWeight = 3;
  localparam int unsigned ClientPick = 4;
  localparam int unsigned DescDestW = 8;

  typedef struct packed {
    addr_t addr;
    logic [DescDestW-1:0] dest;
  } desc_req_t;

  typedef struct packed {
    logic [DescDestW-1:0] dest;
    logic beat;
    logic [DescDataW-1:0] data;
    logic err;
  } desc_rsp_t;

  // per-cycle counter events
  typedef struct packed {
    logic active;
    logic [2:0] edges;
    logic [3:0] rows;
    logic tree_busy;
    logic feat_beat0;
    logic feat_beat1;
    logic index_stall;
    logic [2:0] cache_lookup;
    logic [3:0] cache_hit;
    logic [3:0] cache_miss;
    logic [3:0] cache_merge;
    logic [3:0] cache_bypass;
    logic [1:0] pf_n;
    logic [1:0] pf_p;
    logic [1:0] pf_a;
    logic [1:0] pf_alpha;
    logic [1:0] pf_b;
    logic [1:0] pf_beta;
    logic [1:0] pf_d;
    logic [1:0] pf_delta;
    logic [1:0] pf_md;
    logic [1:0] pf_mf;
    logic [1:0] pf_mp;
    logic [1:0] pf_m;
    logic [1:0] pick;
    logic [1:0] pick_replace;
    logic [2:0] pick_lookup;
    logic [2:0] pick_hit;
    logic [2:0] pick_miss;
    logic [2:0] pick_merge;
  } events_t;

  // register map, byte offsets
  localparam logic [LiteAddrW-1:0] RegId = 12'h000;
  localparam logic [LiteAddrW-1:0] RegVersion = 12'h004;
  localparam logic [LiteAddrW-1:0] RegCtrl = 12'h008;
  localparam logic [LiteAddrW-1:0] RegStatus = 12'h00C;
  localparam logic [LiteAddrW-1:0] RegSplit = 12'h010;
  localparam logic [LiteAddrW-1:0] RegAbort = 12'h014;
  localparam logic [LiteAddrW-1:0] RegIrqStatus = 12'h018;
  localparam logic [LiteAddrW-1:0] RegIrqEnable = 12'h01C;
  localparam logic [LiteAddrW-1:0] RegErrInfo = 12'h020;
  localparam logic [LiteAddrW-1:0] RegErrRingIndex = 12'h024;
  localparam logic [LiteAddrW-1:0] RegErrNode = 12'h028;
  localparam logic [LiteAddrW-1:0] RegErrEdge = 12'h02C;
  localparam logic [LiteAddrW-1:0] RegCplBaseLo = 12'h030;
  localparam logic [LiteAddrW-1:0] RegCplBaseHi = 12'h034;
  localparam logic [LiteAddrW-1:0] RegCplSize = 12'h038;
  localparam logic [LiteAddrW-1:0] RegCplProd = 12'h03C;
  localparam logic [LiteAddrW-1:0] RegCplCons = 12'h040;
  localparam logic [LiteAddrW-1:0] RegCplErr = 12'h044;
  localparam logic [LiteAddrW-1:0] RegRingBase = 12'h100;
  localparam logic [LiteAddrW-1:0] RegRingStride = 12'h020;
  localparam logic [LiteAddrW-1:0] RingBaseLo = 12'h000;
  localparam logic [LiteAddrW-1:0] RingBaseHi = 12'h004;
  localparam logic [LiteAddrW-1:0] RingSize = 12'h008;
  localparam logic [LiteAddrW-1:0] RingCtrl = 12'h00C;
  localparam logic [LiteAddrW-1:0] RingTail = 12'h010;
  localparam logic [LiteAddrW-1:0] RingHead = 12'h014;
  localparam logic [LiteAddrW-1:0] RegCounterBase = 12'h200;

  localparam logic [31:0] IdValue = 32'h4142_5847;
  localparam logic [31:0] VersionValue = 32'h0001_0100;

  typedef enum int unsigned {
    CNT_ACTIVE       = 0,
    CNT_FEAT_BEATS0  = 1,
    CNT_FEAT_BEATS1  = 2,
    CNT_TREE_BUSY    = 3,
    CNT_INDEX_STALL  = 4,
    CNT_EDGES        = 5,
    CNT_ROWS         = 6,
    CNT_CACHE_LOOKUP = 7,
    CNT_CACHE_HIT    = 8,
    CNT_CACHE_MISS   = 9,
    CNT_CACHE_MERGE  = 10,
    CNT_CACHE_BYPASS = 11,
    CNT_PF_N         = 12,
    CNT_PF_P         = 13,
    CNT_PF_A         = 14,
    CNT_PF_ALPHA     = 15,
    CNT_PF_B         = 16,
    CNT_PF_BETA      = 17,
    CNT_PF_D         = 18,
    CNT_PF_DELTA     = 19,
    CNT_PF_MD        = 20,
    CNT_PF_MF        = 21,
    CNT_PF_MP        = 22,
    CNT_PF_M         = 23,
    CNT_PICKS        = 24,
    CNT_PICK_REPLACE = 25,
    CNT_PICK_LOOKUP  = 26,
    CNT_PICK_HIT     = 27,
    CNT_PICK_MISS    = 28,
    CNT_PICK_MERGE   = 29
  } counter_e;
  localparam int unsigned NumCounters = 30;
  localparam int unsigned CounterIdxW = 5;

  // interrupt status bits
  localparam int unsigned IrqDone = 0;
  localparam int unsigned IrqError = 1;
  localparam int unsigned IrqCplWriteErr = 2;
  localparam int unsigned IrqFetchErr = 3;
  localparam int unsigned IrqBits = 4;

  // helpers
  function automatic logic [4:0] chunks_of(input logic [RowLenW-1:0] row_len);
    return 5'((row_len + RowLenW'(63)) >> 6);
  endfunction

  function automatic logic [3:0] partials_of(input logic [4:0] chunks, input logic short_row);
    if (short_row || chunks == 5'd1) return 4'd8;
    if (chunks <= 5'd3) return 4'd4;
    if (chunks <= 5'd7) return 4'd2;
    return 4'd1;
  endfunction

  // lane operation: bit 2 integer lanes, bits 1:0 add, max or min
  function automatic logic [2:0] lane_kind_of(op_e op, in_fmt_e in_fmt);
    logic [1:0] kind;
    unique case (op)
      OP_MAX:  kind = 2'd1;
      OP_MIN:  kind = 2'd2;
      default: kind = 2'd0;
    endcase
    return {in_fmt == IN_INT8, kind};
  endfunction

  // operand that leaves the other unchanged, -0 for FP32 sums
  function automatic logic [31:0] lane_identity_of(input logic [2:0] kind);
    unique case (kind)
      3'd1: return 32'hFF80_0000;
      3'd2: return 32'h7F80_0000;
      3'd4: return 32'h0000_0000;
      3'd5: return 32'h8000_0000;
      3'd6: return 32'h7FFF_FFFF;
      default: return 32'h8000_0000;
    endcase
  endfunction

  // max and min of one kind in one step, -0 below +0, a NaN wins as the canonical NaN
  function automatic logic [31:0] lane_pick_of(input logic [2:0] kind, input logic [31:0] a,
                                               input logic [31:0] b);
    logic a_nan;
    logic b_nan;
    logic a_above;
    a_nan = !kind[2] && a[30:23] == 8'hFF && a[22:0] != '0;
    b_nan = !kind[2] && b[30:23] == 8'hFF && b[22:0] != '0;
    if (kind[2]) begin
      a_above = $signed(a) > $signed(b);
    end else begin
      a_above = (a[31] ? ~a : {1'b1, a[30:0]}) > (b[31] ? ~b : {1'b1, b[30:0]});
    end
    if (a_nan || b_nan) return 32'h7FC0_0000;
    if (a_above == (kind[1:0] == 2'd1)) return a;
    return b;
  endfunction

  // short rows of max and min fill lane groups across nodes
  function automatic logic fills_groups(input logic [5:0] row_slot, input op_e op);
    return row_slot != '0 && (op == OP_MAX || op == OP_MIN);
  endfunction

  function automatic logic [5:0] row_slot_of(input logic [RowLenW-1:0] row_len);
    if (row_len <= RowLenW'(8)) return 6'd8;
    if (row_len <= RowLenW'(16)) return 6'd16;
    if (row_len <= RowLenW'(32)) return 6'd32;
    return 6'd0;
  endfunction

endpackage
