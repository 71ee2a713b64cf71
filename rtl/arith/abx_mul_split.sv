`include "abx_assert.svh"

module abx_mul_split #(
    parameter int unsigned AWidth = 32,
    parameter int unsigned BWidth = 32,
    // the product is Offset + a * b, or Offset - a * b, modulo 2^PWidth
    parameter int unsigned PWidth = AWidth + BWidth,
    parameter bit Negate = 1'b0,
    parameter logic [PWidth-1:0] Offset = '0,
    // carry-select final add, for products up to about 48 bits. wider ones keep the
    // prefix adder, whose halves would be too long.
    parameter bit CarrySelect = 1'b0
) (
    input  logic              clk_i,
    input  logic [AWidth-1:0] a_i,
    input  logic [BWidth-1:0] b_i,
    output logic [PWidth-1:0] product_o
);

  // rows per bit, plus offset
  localparam int unsigned Rows = AWidth + 1;

  function automatic int unsigned rows_after(input int unsigned rounds);
    int unsigned count;
    count = Rows;
    for (int round = 0; round < rounds; round++) begin
      count = 2 * (count / 3) + count % 3;
    end
    return count;
  endfunction

  function automatic int unsigned rounds_needed();
    int unsigned rounds;
    rounds = 0;
    for (int round = 0; round < Rows; round++) begin
      if (rows_after(round) > 2) begin
        rounds = round + 1;
      end
    end
    return rounds;
  endfunction

  localparam int unsigned Rounds = rounds_needed();

  // stage 1: 3:2 compression to a sum and a carry word. a negated row is its
  // complement plus one, the ones going into the offset row.
  logic [Rows-1:0][PWidth-1:0] rows;
  logic [PWidth-1:0] level[Rounds+1][Rows]  /* verilator split_var */;

  always_comb begin
    for (int row = 0; row < AWidth; row++) begin
      rows[row] = a_i[row] ? PWidth'(PWidth'(b_i) << row) : '0;
      if (Negate) begin
        rows[row] = ~rows[row];
      end
    end
    rows[Rows-1] = Offset + (Negate ? PWidth'(AWidth) : '0);
  end

  for (genvar row = 0; row < Rows; row++) begin : g_row
    assign level[0][row] = rows[row];
  end

  for (genvar round = 0; round < Rounds; round++) begin : g_round
    localparam int unsigned Count = rows_after(round);
    localparam int unsigned Groups = Count / 3;

    for (genvar group = 0; group < Groups; group++) begin : g_group
      logic [PWidth-1:0] x;
      logic [PWidth-1:0] y;
      logic [PWidth-1:0] z;

      assign x = level[round][3*group];
      assign y = level[round][3*group+1];
      assign z = level[round][3*group+2];
      assign level[round+1][2*group] = x ^ y ^ z;
      assign level[round+1][2*group+1] = PWidth'({(x & y) | (x & z) | (y & z), 1'b0});
    end

    for (genvar rest = 0; rest < Count % 3; rest++) begin : g_rest
      assign level[round+1][2*Groups+rest] = level[round][3*Groups+rest];
    end

    for (genvar unused = rows_after(round + 1); unused < Rows; unused++) begin : g_unused
      assign level[round+1][unused] = '0;
    end
  end

  logic [PWidth-1:0] sum_q;
  logic [PWidth-1:0] carry_q;

  always_ff @(posedge clk_i) begin
    sum_q   <= level[Rounds][0];
    carry_q <= level[Rounds][1];
  end

  // stage 2: final add
  if (CarrySelect) begin : g_select
    // the upper half is formed for both carries and picked by the lower
    // carry-out, because synthesis builds each half as a ripple chain
    localparam int unsigned LowW = PWidth / 2;
    localparam int unsigned HighW = PWidth - LowW;

    logic [LowW:0] low_sum;
    logic [HighW-1:0] high_sum;
    logic [HighW-1:0] high_sum_carried;

    assign low_sum = {1'b0, sum_q[LowW-1:0]} + {1'b0, carry_q[LowW-1:0]};
    assign high_sum = sum_q[PWidth-1:LowW] + carry_q[PWidth-1:LowW];
    assign high_sum_carried = sum_q[PWidth-1:LowW] + carry_q[PWidth-1:LowW] + HighW'(1);

    always_ff @(posedge clk_i) begin
      product_o <= {low_sum[LowW] ? high_sum_carried : high_sum, low_sum[LowW-1:0]};
    end
  end else begin : g_prefix
    // a parallel prefix adder written out, because the ripple adder that
    // synthesis builds for a plus of this width misses the clock
    always_ff @(posedge clk_i) begin
      logic [PWidth-1:0] generated;
      logic [PWidth-1:0] propagated;
      generated  = sum_q & carry_q;
      propagated = sum_q ^ carry_q;
      for (int distance = 1; distance < PWidth; distance *= 2) begin
        for (int position = PWidth - 1; position >= distance; position--) begin
          generated[position] = generated[position] | (propagated[position] & generated[position-distance]);
          propagated[position] = propagated[position] & propagated[position-distance];
        end
      end
      product_o <= sum_q ^ carry_q ^ {generated[PWidth-2:0], 1'b0};
    end
  end

  // checks
  `ABX_ASSERT_NORESET(ProductKnown, $isunknown($past({a_i, b_i}, 2)) || !$isunknown(product_o))

endmodule
