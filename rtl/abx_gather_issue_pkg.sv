package abx_gather_issue_pkg;

  import abx_pkg::*;

  localparam int unsigned Lanes4 = EdgesPerBeat;
  localparam int unsigned EntriesW = 7;

  // a degree-0 run reads no edge, so edge_num holds the run's length on its beat
  typedef struct packed {
    item_kind_e kind;
    job_tag_t tag;
    slot_t slot;
    logic [31:0] pos;
    slot_t next_slot;
    logic [31:0] next_pos;
    logic [2:0] split;
    edge_idx_t edge_num;
    edge_idx_t pick_edge;
    logic sampled;
    logic listed;
    logic [2:0] count;
    logic last;
    err_e err;
    logic [Lanes4-1:0][31:0] weight;
  } head_t;

  typedef struct packed {
    head_t head;
    logic [Lanes4-1:0][AddrW-1:0] row_addr;
    logic [Lanes4-1:0] in_range;
  } addressed_t;

  // a sampled beat holds at most two picks, each with its own edge, so lane 1
  // keeps the edge it was given
  function automatic edge_idx_t lane_edge_of(input head_t head, input int unsigned lane);
    if (head.sampled && lane == 1) return head.pick_edge;
    return head.edge_num + 32'(lane);
  endfunction

  // job end fields
  typedef struct packed {
    job_tag_t tag;
    slot_t slot;
    logic [31:0] pos;
    err_e err;
  } job_end_t;

endpackage
