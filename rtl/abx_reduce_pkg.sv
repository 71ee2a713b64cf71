package abx_reduce_pkg;
  import abx_pkg::*;

  localparam int unsigned PoolAddrW = 6;
  localparam int unsigned Results = MaxRowsPerGroup + 1;
  localparam int unsigned ResultsW = $clog2(Results + 1);
  localparam int unsigned NodeQueueDepth = 32;
  localparam int unsigned NodeQueueCountW = $clog2(NodeQueueDepth + 1);

  // op facts that travel with the data from issue to the pool write
  typedef struct packed {
    logic valid;
    logic has_data;
    logic first;
    logic fill;
    logic joins;
    logic write;
    logic [MaxRowsPerGroup-1:0] rows;
    logic [MaxRowsPerGroup-1:0] ends;
    logic [ResultsW-1:0] results;
    logic [PoolAddrW-1:0] word;
    logic [2:0] kind;
    logic pack;
    logic [MaxRowsPerGroup-1:0][1:0] blocks;
  } acc_meta_t;

  // job facts, decoded a cycle ahead for every tag
  typedef struct packed {
    logic [1:0] levels;
    logic weighted;
    logic [2:0] kind;
    logic fill;
    logic pack;
    logic [4:0] chunks;
    logic [3:0] partials;
    logic [RowLenW-1:0] row_len;
    logic [5:0] row_slot;
    logic [3:0] wfrac;
  } job_info_t;

  typedef struct packed {
    err_e err;
    edge_idx_t edge_num;
  } first_err_t;

  // tree levels of a short-row job, 0 for long rows
  function automatic logic [1:0] tree_levels(input logic [5:0] row_slot);
    unique case (row_slot)
      6'd32: return 2'd1;
      6'd16: return 2'd2;
      6'd8: return 2'd3;
      default: return 2'd0;
    endcase
  endfunction

  // sums of 8 and 16-lane rows share groups in aligned blocks of at least two rows
  function automatic logic packs_groups(input logic [5:0] row_slot, input op_e op);
    return (row_slot == 6'd8 || row_slot == 6'd16) && (op == OP_SUM || op == OP_WSUM || op == OP_MEAN);
  endfunction

  // tree level that closes a block of r rows
  function automatic logic [1:0] block_level(input logic [3:0] rows);
    if (rows <= 4'd2) return 2'd1;
    if (rows <= 4'd4) return 2'd2;
    return 2'd3;
  endfunction

  function automatic logic [Lanes-1:0] chunk_mask(input logic [RowLenW-1:0] row_len,
                                                  input logic [3:0] chunk);
    logic [RowLenW-1:0] remaining;
    remaining = row_len - {chunk, 6'd0};
    if (remaining >= RowLenW'(Lanes)) begin
      return '1;
    end
    return (Lanes'(1) << remaining) - Lanes'(1);
  endfunction

  // partial q = g mod P, chunk c of it at q * C + c
  function automatic logic [PoolAddrW-1:0] word_of(
      input logic [PoolAddrW-1:0] base, input logic [31:0] group, input logic [3:0] chunk,
      input logic [3:0] partials, input logic [4:0] chunks);
    logic [3:0] partial;
    partial = group[3:0] & (partials - 4'd1);
    if (chunks == 5'd16) begin
      return base + PoolAddrW'(chunk);
    end
    return base + PoolAddrW'(partial * chunks[3:0] + 4'(chunk));
  endfunction

  // waiver: only the row shape, the operation and the weight format of a job are used here
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic job_info_t job_info_of(input job_ctx_t job);
    job_info_t info;
    info.levels = tree_levels(job.row_slot);
    info.weighted = job.op == OP_WSUM;
    info.kind = lane_kind_of(job.op, job.in_fmt);
    info.fill = fills_groups(job.row_slot, job.op);
    info.pack = packs_groups(job.row_slot, job.op);
    info.chunks = (info.levels != 2'd0) ? 5'd1 : job.chunks;
    info.partials = job.partials;
    info.row_len = job.row_len;
    info.row_slot = job.row_slot;
    info.wfrac = job.wfrac;
    return info;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // first error of every row's node up to and including the row. a node starts
  // after a row that ends one, and the first continues the carried node
  function automatic first_err_t [MaxRowsPerGroup-1:0] node_errors(
      input logic [MaxRowsPerGroup-1:0] rows, input logic [MaxRowsPerGroup-1:0] ends,
      input err_e [MaxRowsPerGroup-1:0] row_err,
      input edge_idx_t [MaxRowsPerGroup-1:0] row_err_edge, input first_err_t carried);
    first_err_t [MaxRowsPerGroup-1:0] seen;
    logic [MaxRowsPerGroup-1:0] failed;
    logic [MaxRowsPerGroup-1:0] closed;
    logic [MaxRowsPerGroup-1:0] first_failed;

    // each row is picked by flags over the whole group, so no error word
    // passes from row to row
    for (int row = 0; row < MaxRowsPerGroup; row++) begin
      failed[row] = rows[row] && row_err[row] != ERR_NONE;
      closed[row] = rows[row] && ends[row];
    end

    // first failed row of its node within the group
    for (int row = 0; row < MaxRowsPerGroup; row++) begin
      logic open;
      open = 1'b1;
      first_failed[row] = failed[row];
      for (int earlier = row - 1; earlier >= 0; earlier--) begin
        open = open && !closed[earlier];
        if (open && failed[earlier]) begin
          first_failed[row] = 1'b0;
        end
      end
    end

    for (int row = 0; row < MaxRowsPerGroup; row++) begin
      logic from_start;
      logic found;
      logic [$bits(err_e)-1:0] err;
      edge_idx_t edge_num;
      from_start = 1'b1;
      for (int earlier = 0; earlier < row; earlier++) begin
        from_start = from_start && !closed[earlier];
      end

      found = 1'b0;
      err = '0;
      edge_num = '0;
      for (int pick = 0; pick <= row; pick++) begin
        logic reaches;
        reaches = first_failed[pick];
        for (int between = pick; between < row; between++) begin
          reaches = reaches && !closed[between];
        end
        found = found || reaches;
        err = err | ({$bits(err_e){reaches}} & row_err[pick]);
        edge_num = edge_num | ({$bits(edge_idx_t){reaches}} & row_err_edge[pick]);
      end

      if (from_start && (carried.err != ERR_NONE || !found)) begin
        seen[row] = carried;
      end else begin
        seen[row] = '{err: err_e'(err), edge_num: edge_num};
      end
    end
    return seen;
  endfunction

  // the scan compares max and min operands as unsigned order keys: a float's
  // sign folds its magnitude below zero, so -0 sits below +0, and an
  // integer's sign bit is flipped
  function automatic logic [31:0] order_key_of(input logic [2:0] kind, input logic [31:0] value);
    if (kind[2]) return {~value[31], value[30:0]};
    return value[31] ? ~value : {1'b1, value[30:0]};
  endfunction

  function automatic logic [31:0] value_of_key(input logic [2:0] kind, input logic [31:0] key);
    if (kind[2]) return {~key[31], key[30:0]};
    return key[31] ? {1'b0, key[30:0]} : ~key;
  endfunction

  function automatic logic lane_nan_of(input logic [2:0] kind, input logic [31:0] value);
    return !kind[2] && value[30:23] == 8'hFF && value[22:0] != '0;
  endfunction

endpackage
