`include "abx_assert.svh"

module abx_fifo
  import abx_ram_pkg::*;
#(
    parameter  int unsigned Width      = 32,
    parameter  int unsigned Depth      = 4,
    parameter  bit          FixedHead  = 1'b0,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  push_valid_i,
    output logic                  push_ready_o,
    input  logic [     Width-1:0] push_data_i,
    output logic                  pop_valid_o,
    input  logic                  pop_ready_i,
    output logic [     Width-1:0] pop_data_o,
    output logic [CountWidth-1:0] count_o
);

  localparam int unsigned PtrWidth = $clog2(Depth);

  logic push;
  logic pop;
  logic [CountWidth-1:0] count_q;

  assign push_ready_o = count_q < CountWidth'(Depth);
  assign push = push_valid_i && push_ready_o;
  assign pop = pop_valid_o && pop_ready_i;
  assign count_o = count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (push != pop) begin
      count_q <= push ? count_q + 1'b1 : count_q - 1'b1;
    end
  end

  function automatic logic [PtrWidth-1:0] next_ptr(logic [PtrWidth-1:0] ptr);
    return (ptr == PtrWidth'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  if (Width * Depth <= FlopMaxBits) begin : g_flops

    logic [Width-1:0] mem_q[Depth];
    logic [PtrWidth-1:0] wr_ptr_q;
    logic [PtrWidth-1:0] rd_ptr_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wr_ptr_q <= '0;
        rd_ptr_q <= '0;
      end else begin
        if (push) begin
          wr_ptr_q <= next_ptr(wr_ptr_q);
        end
        if (pop) begin
          rd_ptr_q <= next_ptr(rd_ptr_q);
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (push) begin
        mem_q[wr_ptr_q] <= push_data_i;
      end
    end

    // the guard lets synthesis see that the read stays inside an array whose
    // depth is not a power of two
    assign pop_valid_o = count_q != '0;
    assign pop_data_o  = (32'(rd_ptr_q) < Depth) ? mem_q[rd_ptr_q] : '0;

  end else begin : g_ram

    // a push skips the RAM while it is empty and the output registers have
    // room, to avoid a bubble behind the read in flight
    logic [PtrWidth-1:0] wr_ptr_q;
    logic [PtrWidth-1:0] rd_ptr_q;
    logic [CountWidth-1:0] ram_count_q;
    logic ram_read;
    logic ram_write;
    logic in_flight_q;
    logic [Width-1:0] ram_rd_data;
    logic bypass;

    logic [Width-1:0] out_data_q[2];
    logic [1:0] out_count_q;
    logic [1:0] out_used;

    assign out_used = out_count_q + 2'(in_flight_q) - 2'(pop);
    assign bypass = push && ram_count_q == '0 && out_used < 2'd2;
    assign ram_write = push && !bypass;
    assign ram_read = ram_count_q != '0 && out_used < 2'd2;

    abx_ram_1r1w #(
        .Depth(Depth),
        .Width(Width)
    ) u_ram (
        .clk_i    (clk_i),
        .wr_en_i  (ram_write),
        .wr_addr_i(wr_ptr_q),
        .wr_data_i(push_data_i),
        .rd_en_i  (ram_read),
        .rd_addr_i(rd_ptr_q),
        .rd_data_o(ram_rd_data)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wr_ptr_q    <= '0;
        rd_ptr_q    <= '0;
        ram_count_q <= '0;
        in_flight_q <= 1'b0;
      end else begin
        if (ram_write) begin
          wr_ptr_q <= next_ptr(wr_ptr_q);
        end
        if (ram_read) begin
          rd_ptr_q <= next_ptr(rd_ptr_q);
        end
        if (ram_write != ram_read) begin
          ram_count_q <= ram_write ? ram_count_q + 1'b1 : ram_count_q - 1'b1;
        end
        in_flight_q <= ram_read;
      end
    end

    // output registers
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        out_count_q <= '0;
      end else begin
        out_count_q <= out_count_q + 2'(in_flight_q) + 2'(bypass) - 2'(pop);
      end
    end

    assign pop_valid_o = out_count_q != '0;

    // returning word first
    if (FixedHead) begin : g_fixed_head

      // the head stays in register 0, so that a consumer whose ready depends on
      // the head sees it straight from a flop
      logic [1:0] out_keep;
      logic [Width-1:0] first_in;

      assign out_keep = out_count_q - 2'(pop);
      assign first_in = in_flight_q ? ram_rd_data : push_data_i;

      always_ff @(posedge clk_i) begin
        if (pop && out_count_q == 2'd2) begin
          out_data_q[0] <= out_data_q[1];
        end else if (out_keep == 2'd0 && (in_flight_q || bypass)) begin
          out_data_q[0] <= first_in;
        end
        if (out_keep == 2'd1 && (in_flight_q || bypass)) begin
          out_data_q[1] <= first_in;
        end else if (out_keep == 2'd0 && in_flight_q && bypass) begin
          out_data_q[1] <= push_data_i;
        end
      end

      assign pop_data_o = out_data_q[0];

    end else begin : g_ring_head

      logic out_head_q;
      logic out_tail;

      assign out_tail = out_head_q ^ out_count_q[0];

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          out_head_q <= 1'b0;
        end else if (pop) begin
          out_head_q <= !out_head_q;
        end
      end

      for (genvar i = 0; i < 2; i++) begin : g_out
        logic at_tail;

        assign at_tail = out_tail == 1'(i);

        always_ff @(posedge clk_i) begin
          if (in_flight_q && at_tail) begin
            out_data_q[i] <= ram_rd_data;
          end else if (bypass && (at_tail != in_flight_q)) begin
            out_data_q[i] <= push_data_i;
          end
        end
      end

      assign pop_data_o = out_data_q[out_head_q];

    end

    `ABX_ASSERT(CountsAgree,
                count_q == ram_count_q + CountWidth'(in_flight_q) + CountWidth'(out_count_q))
    `ABX_ASSERT_NEVER(OutputOverflow, out_count_q > 2'd2)
    `ABX_ASSERT_NEVER(RamOverflow, ram_count_q > CountWidth'(Depth))
    `ABX_ASSERT_NEVER(PopWhileEmpty, pop && count_q == '0)

  end

  `ABX_ASSERT_IMPLIES(ValidWhenFull, count_q == CountWidth'(Depth), pop_valid_o)
  `ABX_ASSERT_KNOWN(PushValidKnown, push_valid_i)
  `ABX_ASSERT_KNOWN(PopReadyKnown, pop_ready_i)
  `ABX_ASSERT_KNOWN(PopValidKnown, pop_valid_o)
  `ABX_ASSERT_IMPLIES(PopDataKnown, pop_valid_o, !$isunknown(pop_data_o))
  `ABX_ASSERT_HANDSHAKE(PushStable, push_valid_i, push_ready_o, push_data_i)
  `ABX_ASSERT_HANDSHAKE(PopStable, pop_valid_o, pop_ready_i, pop_data_o)

endmodule
