package abx_index_streamer_pkg;

  import abx_pkg::*;

  localparam int unsigned Recs = NumJobs;
  localparam int unsigned RecW = $clog2(Recs);
  localparam int unsigned PosW = $clog2(IndexLines);
  localparam int unsigned LineNumW = 30;
  localparam int unsigned Streams = 2;
  localparam int unsigned StreamIndex = 0;
  localparam int unsigned StreamWeight = 1;
  localparam int unsigned WordsPerLine = LineBytes / 4;

  typedef struct packed {
    item_kind_e kind;
    job_tag_t tag;
    slot_t slot;
    logic [31:0] pos;
    slot_t next_slot;
    logic [31:0] next_pos;
    logic [2:0] split;
    edge_idx_t edge_num;
    logic [2:0] count;
    logic first;
    logic last;
    err_e err;
    logic [RecW-1:0] rec;
    logic stream;
    logic weighted;
  } beat_t;

  typedef struct packed {
    logic [3:0] word;
    logic [LineNumW-1:0] first_line;
    logic [LineNumW-1:0] last_line;
    logic straddle;
    logic enter;
    logic [LineNumW-1:0] target;
  } lines_t;

  // late beat count step
  function automatic logic [31:0] step_up(input logic [31:0] value, input logic [28:0] upper_next,
                                          input logic [2:0] step);
    logic [3:0] low;
    low = {1'b0, value[2:0]} + {1'b0, step};
    return {low[3] ? upper_next : value[31:3], low[2:0]};
  endfunction

  function automatic logic [31:0] step_down(input logic [31:0] value, input logic [28:0] upper_prev,
                                            input logic [2:0] step);
    logic [3:0] low;
    low = {1'b0, value[2:0]} - {1'b0, step};
    return {low[3] ? upper_prev : value[31:3], low[2:0]};
  endfunction

  // the upper parts are stepped by gates and not by an adder, because synthesis
  // otherwise shares one adder behind the late load select.
  function automatic logic [28:0] ones_below(input logic [28:0] value);
    logic [28:0] prefix;
    prefix = value;
    for (int span = 1; span < 29; span *= 2) begin
      prefix = prefix & ((prefix << span) | ((29'(1) << span) - 29'(1)));
    end
    return {prefix[27:0], 1'b1};
  endfunction

  function automatic logic [28:0] upper_up(input logic [28:0] value);
    return value ^ ones_below(value);
  endfunction

  function automatic logic [28:0] upper_down(input logic [28:0] value);
    return value ^ ones_below(~value);
  endfunction

endpackage
