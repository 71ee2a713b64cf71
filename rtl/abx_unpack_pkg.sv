package abx_unpack_pkg;
  import abx_pkg::*;

  // one retired entry after intake
  typedef struct packed {
    logic marker;
    logic completes;
    logic node_end;
    logic edge_last;
    logic straddle;
    logic [8:0] start;
    logic [8:0] head_end;
    logic [6:0] tail_end;
    logic half_reach;
    logic tail_half_reach;
    logic short_row;
    logic fill;
    logic pack;
    logic node_start;
    logic breaks;
    in_fmt_e fmt;
    logic [31:0] group;
    logic [3:0] chunk;
    logic [2:0] row_index;
    logic [6:0] lane_count;
    logic [6:0] tail_lanes;
    logic [5:0] row_slot;
    logic [2:0] word_shift;
    err_e err;
    edge_idx_t edge_num;
    logic [31:0] weight;
    slot_info_t info;
    line_t data;
  } piece_t;

  // lowest and highest set lane, each bit from an or of the lanes beside it
  function automatic logic [RetireWidth-1:0] lowest_one(input logic [RetireWidth-1:0] bits);
    logic [RetireWidth-1:0] hot;
    for (int i = 0; i < RetireWidth; i++) begin
      hot[i] = bits[i] && (bits & ((RetireWidth'(1) << i) - 1'b1)) == '0;
    end
    return hot;
  endfunction

  function automatic logic [RetireWidth-1:0] highest_one(input logic [RetireWidth-1:0] bits);
    logic [RetireWidth-1:0] hot;
    for (int i = 0; i < RetireWidth; i++) begin
      hot[i] = bits[i] && (bits >> i) == RetireWidth'(1);
    end
    return hot;
  endfunction

  function automatic logic [2:0] lane_of(input logic [RetireWidth-1:0] hot);
    logic [2:0] lane;
    lane = '0;
    for (int i = 0; i < RetireWidth; i++) begin
      lane |= hot[i] ? 3'(i) : 3'd0;
    end
    return lane;
  endfunction

endpackage
