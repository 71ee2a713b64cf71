package abx_sampler_pkg;

  import abx_pkg::*;

  // generator sizes
  localparam int unsigned ThreefryStages = 26;
  localparam int unsigned GenDepth = 64;
  localparam int unsigned PickIdxW = 7;
  localparam logic [31:0] KeyParity = 32'h1BD1_1BDA;

  // line store sizes
  localparam int unsigned StoreLines = 128;
  localparam int unsigned StoreIdW = $clog2(StoreLines);
  localparam int unsigned StoreRows = 2 * StoreLines;
  localparam int unsigned StoreRowW = $clog2(StoreRows);
  localparam int unsigned RefW = 10;
  localparam int unsigned QueueDepth = 256;
  localparam int unsigned MissDepth = 32;
  localparam int unsigned LineNumW = AddrW - 6;

  typedef enum logic [1:0] {
    MODE_PASS    = 2'd0,
    MODE_DIRECT  = 2'd1,
    MODE_FLOYD   = 2'd2,
    MODE_REPLACE = 2'd3
  } pick_mode_e;

  // a degree-0 run has no picks, so its length rides in edge_base here, in
  // the pair and in edge_num[0] of the head
  typedef struct packed {
    item_kind_e kind;
    job_tag_t tag;
    slot_t slot;
    err_e err;
    logic first;
    logic last;
    logic [1:0] count;
    logic [PickIdxW-1:0] index;
    pick_mode_e mode;
    logic [31:0] degree;
    edge_idx_t edge_base;
  } block_t;

  // generator output picks
  typedef struct packed {
    item_kind_e kind;
    job_tag_t tag;
    slot_t slot;
    err_e err;
    logic first;
    logic last;
    logic [1:0] count;
    logic [PickIdxW-1:0] index;
    edge_idx_t edge_base;
    logic [1:0][31:0] offset;
  } pick_pair_t;

  // lookup to beat fields
  typedef struct packed {
    item_kind_e kind;
    job_tag_t tag;
    slot_t slot;
    err_e err;
    logic first;
    logic last;
    logic [1:0] count;
    logic [PickIdxW-1:0] index;
    logic weighted;
    edge_idx_t [1:0] edge_num;
  } pick_head_t;

  // one lookup of two lines
  typedef struct packed {
    pick_head_t head;
    logic [1:0] need;
    logic [1:0][LineNumW-1:0] line;
    logic [1:0][3:0] word;
  } lookup_t;

  typedef struct packed {
    pick_head_t head;
    logic [1:0] use_line;
    logic [1:0][StoreIdW-1:0] line;
    logic [1:0][3:0] word;
  } queue_entry_t;

  typedef struct packed {
    logic [LineNumW-1:0] line;
    logic [StoreIdW-1:0] id;
  } miss_t;

endpackage
