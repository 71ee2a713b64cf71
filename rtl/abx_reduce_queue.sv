`include "abx_assert.svh"

module abx_reduce_queue
  import abx_pkg::*;
#(
    parameter  int unsigned Depth   = 32,
    parameter  int unsigned Pushes  = MaxRowsPerGroup + 1,
    parameter  int unsigned Pops    = NodesPerBeat,
    parameter  int unsigned SideW   = 1,
    parameter  bit          PushReg = 1'b0,
    localparam int unsigned CountW  = $clog2(Depth + 1),
    localparam int unsigned PushW   = $clog2(Pushes + 1),
    localparam int unsigned PopW    = $clog2(Pops + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic         [ PushW-1:0]            push_count_i,
    input  node_result_t [Pushes-1:0]            push_data_i,
    input  logic         [Pushes-1:0][SideW-1:0] push_side_i,
    output logic         [CountW-1:0]            free_o,

    // pop_valid_o[i] holds while more than i entries wait; the pops taken are
    // always the first pop_count_i of them
    output logic         [Pops-1:0]            pop_valid_o,
    input  logic         [PopW-1:0]            pop_count_i,
    output node_result_t [Pops-1:0]            pop_data_o,
    output logic         [Pops-1:0][SideW-1:0] pop_side_o,

    output logic [CountW-1:0] count_o
);

  localparam int unsigned IndexW = $clog2(Depth);

  node_result_t [Depth-1:0] entries_q;
  logic [Depth-1:0][SideW-1:0] sides_q;
  logic [IndexW-1:0] head_q;
  logic [IndexW-1:0] tail_q;
  logic [CountW-1:0] count_q;
  logic [CountW-1:0] free_q;

  // entries being written
  logic [PushW-1:0] write_count;
  node_result_t [Pushes-1:0] write_data;
  logic [Pushes-1:0][SideW-1:0] write_side;

  // with PushReg the pushes are registered before the entries are written, so
  // the entry write sees no logic of the pusher. free_q already counts them.
  if (PushReg) begin : g_push_reg
    logic [PushW-1:0] push_count_q;
    node_result_t [Pushes-1:0] push_data_q;
    logic [Pushes-1:0][SideW-1:0] push_side_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        push_count_q <= '0;
      end else begin
        push_count_q <= push_count_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (push_count_i != '0) begin
        push_data_q <= push_data_i;
        push_side_q <= push_side_i;
      end
    end

    assign write_count = push_count_q;
    assign write_data  = push_data_q;
    assign write_side  = push_side_q;
  end else begin : g_push_direct
    assign write_count = push_count_i;
    assign write_data  = push_data_i;
    assign write_side  = push_side_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
      free_q  <= CountW'(Depth);
    end else begin
      head_q  <= head_q + IndexW'(pop_count_i);
      tail_q  <= tail_q + IndexW'(write_count);
      count_q <= count_q + CountW'(write_count) - CountW'(pop_count_i);
      free_q  <= free_q - CountW'(push_count_i) + CountW'(pop_count_i);
    end
  end

  // results of one group land in consecutive entries
  for (genvar entry = 0; entry < Depth; entry++) begin : g_entry
    logic [IndexW-1:0] offset;

    assign offset = IndexW'(entry) - tail_q;

    always_ff @(posedge clk_i) begin
      for (int push = 0; push < Pushes; push++) begin
        if (32'(offset) == push && push < 32'(write_count)) begin
          entries_q[entry] <= write_data[push];
          sides_q[entry]   <= write_side[push];
        end
      end
    end
  end

  for (genvar pop = 0; pop < Pops; pop++) begin : g_pop
    assign pop_valid_o[pop] = 32'(count_q) > pop;
    assign pop_data_o[pop]  = entries_q[head_q+IndexW'(pop)];
    assign pop_side_o[pop]  = sides_q[head_q+IndexW'(pop)];
  end

  assign free_o  = free_q;
  assign count_o = count_q;

  `ABX_ASSERT_KNOWN(PushCountKnown, push_count_i)
  `ABX_ASSERT_KNOWN(PopCountKnown, pop_count_i)
  `ABX_ASSERT_NEVER(PushOverflow, 32'(push_count_i) > 32'(free_o))
  `ABX_ASSERT_NEVER(TooManyPushes, 32'(push_count_i) > Pushes)
  `ABX_ASSERT_NEVER(PopUnderflow, 32'(pop_count_i) > 32'(count_q))
  `ABX_ASSERT_NEVER(CountOverflow, count_q > CountW'(Depth))
  `ABX_ASSERT(FreeAgrees, 32'(free_q) + 32'(count_q) + (PushReg ? 32'(write_count) : 0) == Depth)
  `ABX_COVER(SeveralPushes, push_count_i > PushW'(1))
  `ABX_COVER(SeveralPops, pop_count_i > PopW'(1))

endmodule
