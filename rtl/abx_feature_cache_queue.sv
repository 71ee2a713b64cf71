`include "abx_assert.svh"

module abx_feature_cache_queue #(
    parameter  int unsigned Width      = 60,
    parameter  int unsigned Depth      = 4,
    parameter  int unsigned Pushes     = 4,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic [    Pushes-1:0]            push_i,
    input  logic [    Pushes-1:0][Width-1:0] push_data_i,
    output logic                             pop_valid_o,
    input  logic                             pop_i,
    output logic [     Width-1:0]            pop_data_o,
    output logic [CountWidth-1:0]            count_o
);

  localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1;
  // a pointer plus an offset below Depth, before the wrap
  localparam int unsigned SumWidth = $clog2(2 * Depth);

  logic [Width-1:0] mem_q[Depth];
  logic [PtrWidth-1:0] wr_ptr_q;
  logic [PtrWidth-1:0] rd_ptr_q;
  logic [CountWidth-1:0] count_q;
  logic [CountWidth-1:0] push_count;
  logic [Pushes-1:0][PtrWidth-1:0] slot;

  // pointer plus offset, wrapped at Depth. the offset is below Depth
  // whenever the queue has room for it, so one subtraction is enough.
  function automatic logic [PtrWidth-1:0] wrap(logic [PtrWidth-1:0] ptr,
                                               logic [CountWidth-1:0] offset);
    logic [SumWidth-1:0] sum;
    sum = SumWidth'(ptr) + SumWidth'(offset);
    return (32'(sum) >= Depth) ? PtrWidth'(sum - SumWidth'(Depth)) : PtrWidth'(sum);
  endfunction

  // accepted pushes fill consecutive slots in lane order
  always_comb begin
    logic [CountWidth-1:0] ahead;
    ahead = '0;
    for (int k = 0; k < Pushes; k++) begin
      slot[k] = wrap(wr_ptr_q, ahead);
      ahead   = ahead + CountWidth'(push_i[k]);
    end
    push_count = ahead;
  end

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < Pushes; k++) begin
      if (push_i[k]) begin
        mem_q[slot[k]] <= push_data_i[k];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      wr_ptr_q <= wrap(wr_ptr_q, push_count);
      if (pop_i) begin
        rd_ptr_q <= wrap(rd_ptr_q, CountWidth'(1));
      end
      count_q <= count_q + push_count - CountWidth'(pop_i);
    end
  end

  // the guard lets synthesis see that the read stays inside an array whose
  // depth is not a power of two
  assign pop_valid_o = count_q != '0;
  assign pop_data_o  = (32'(rd_ptr_q) < Depth) ? mem_q[rd_ptr_q] : '0;
  assign count_o     = count_q;

  // pointer distance, which equals the count but for a full queue
  logic [PtrWidth-1:0] gap;
  assign gap = (wr_ptr_q >= rd_ptr_q) ? PtrWidth'(wr_ptr_q - rd_ptr_q)
                                      : PtrWidth'(SumWidth'(wr_ptr_q) + SumWidth'(Depth)
                                                  - SumWidth'(rd_ptr_q));

  `ABX_ASSERT_NEVER(Overflow, 32'(count_q) + 32'(push_count) > Depth)
  `ABX_ASSERT_NEVER(PopEmpty, pop_i && count_q == '0)
  `ABX_ASSERT_NEVER(CountRange, 32'(count_q) > Depth)
  `ABX_ASSERT_NEVER(WritePointerRange, 32'(wr_ptr_q) >= Depth)
  `ABX_ASSERT_NEVER(ReadPointerRange, 32'(rd_ptr_q) >= Depth)
  `ABX_ASSERT_NEVER(PointerGap, 32'(gap) != ((32'(count_q) == Depth) ? 0 : 32'(count_q)))

endmodule
