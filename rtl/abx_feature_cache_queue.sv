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

  localparam int unsigned PtrWidth = $clog2(Depth);

  logic [Width-1:0] mem_q[Depth];
  logic [PtrWidth-1:0] wr_ptr_q;
  logic [PtrWidth-1:0] rd_ptr_q;
  logic [CountWidth-1:0] count_q;
  logic [CountWidth-1:0] push_count;
  logic [Pushes-1:0][PtrWidth-1:0] slot;

  // accepted pushes fill consecutive slots in lane order
  always_comb begin
    logic [CountWidth-1:0] ahead;
    ahead = '0;
    for (int k = 0; k < Pushes; k++) begin
      slot[k] = PtrWidth'(wr_ptr_q + PtrWidth'(ahead));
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
      wr_ptr_q <= PtrWidth'(wr_ptr_q + PtrWidth'(push_count));
      if (pop_i) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      count_q <= count_q + push_count - CountWidth'(pop_i);
    end
  end

  assign pop_valid_o = count_q != '0;
  assign pop_data_o  = mem_q[rd_ptr_q];
  assign count_o     = count_q;

  `ABX_ASSERT_NEVER(Overflow, 32'(count_q) + 32'(push_count) > Depth)
  `ABX_ASSERT_NEVER(PopEmpty, pop_i && count_q == '0)
  `ABX_ASSERT_NEVER(CountRange, 32'(count_q) > Depth)

  if (2 ** PtrWidth != Depth) begin : g_depth_check
    $error("queue depth must be a power of two");
  end

endmodule
