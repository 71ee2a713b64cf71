module abx_fifo_formal
  import abx_sampler_pkg::*;
#(
    parameter int unsigned Width = $bits(queue_entry_t),
    parameter int unsigned Depth = QueueDepth
) (
    input logic clk_i,
    input logic rst_ni,

    input logic             push_valid_i,
    input logic [Width-1:0] push_data_i,
    input logic             pop_ready_i,

    // free choice of the tracked entry
    input logic pick_i
);

  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned PtrW = $clog2(Depth);

  typedef logic [CountW-1:0] count_t;

  // reset in the first cycle only
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !init_q);
  end

  logic push_ready;
  logic pop_valid;
  logic [Width-1:0] pop_data;
  count_t count;

  abx_fifo #(
      .Width    (Width),
      .Depth    (Depth),
      .FixedHead(1'b1)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(push_valid_i),
      .push_ready_o(push_ready),
      .push_data_i (push_data_i),
      .pop_valid_o (pop_valid),
      .pop_ready_i (pop_ready_i),
      .pop_data_o  (pop_data),
      .count_o     (count)
  );

  // entries held, and the tracked entry
  logic push;
  logic pop;
  count_t held_q;
  logic picked_q;
  logic left_q;
  count_t ahead_q;
  logic [Width-1:0] track_q;
  logic tracking;

  assign push = push_valid_i && push_ready;
  assign pop = pop_valid && pop_ready_i;
  assign tracking = picked_q && !left_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      held_q   <= '0;
      picked_q <= 1'b0;
      left_q   <= 1'b0;
      ahead_q  <= '0;
    end else begin
      held_q <= held_q + count_t'(push) - count_t'(pop);
      if (!picked_q && pick_i && push) begin
        picked_q <= 1'b1;
        ahead_q  <= held_q - count_t'(pop);
        track_q  <= push_data_i;
      end
      if (tracking && pop) begin
        if (ahead_q == '0) begin
          left_q <= 1'b1;
        end else begin
          ahead_q <= ahead_q - 1'b1;
        end
      end
    end
  end

  // proof obligations: room and count as held, no pop from an empty queue,
  // and the tracked entry leaves after every older one with its own data
  always_comb begin
    if (rst_ni) begin
      assert (push_ready == (held_q < count_t'(Depth)));
      assert (count == held_q);
      assert (!pop_valid || held_q != '0);
      if (tracking && pop && ahead_q == '0) begin
        assert (pop_data == track_q);
      end
    end
  end

  // induction aids: the head and the next entry in the output registers, a
  // word in flight from the RAM, then the RAM from its read pointer. the RAM
  // is read through its macro models, which must be two rows of two 128-word
  // columns.
  localparam abx_ram_pkg::ram_tiling_t Tiling = abx_ram_pkg::tiling(
      abx_ram_pkg::RamReadWrite, Depth, Width
  );

  if (Width * Depth <= abx_ram_pkg::FlopMaxBits || Tiling.macro_depth != 128
      || Tiling.macro_width != 64 || Tiling.rows != 2 || Tiling.columns != 2) begin : g_shape
    $error("queue is not a RAM of two rows of two 128x64 macros");
  end

  logic [1:0] out_count;
  logic in_flight;
  count_t ram_count;
  logic [PtrW-1:0] rd_ptr;
  logic [PtrW-1:0] wr_ptr;
  logic [PtrW-1:0] track_addr;
  logic [1:0][127:0] row_word;
  logic [Width-1:0] ram_word;

  assign out_count = u_dut.g_ram.out_count_q;
  assign in_flight = u_dut.g_ram.in_flight_q;
  assign ram_count = u_dut.g_ram.ram_count_q;
  assign rd_ptr = u_dut.g_ram.rd_ptr_q;
  assign wr_ptr = u_dut.g_ram.wr_ptr_q;
  assign track_addr = rd_ptr + PtrW'(ahead_q - count_t'(out_count) - count_t'(in_flight));

  assign row_word[0] = {
    u_dut.g_ram.u_ram.g_macros.g_row[0].g_column[1].g_128x64.u_macro.u_model.mem[track_addr[6:0]],
    u_dut.g_ram.u_ram.g_macros.g_row[0].g_column[0].g_128x64.u_macro.u_model.mem[track_addr[6:0]]
  };
  assign row_word[1] = {
    u_dut.g_ram.u_ram.g_macros.g_row[1].g_column[1].g_128x64.u_macro.u_model.mem[track_addr[6:0]],
    u_dut.g_ram.u_ram.g_macros.g_row[1].g_column[0].g_128x64.u_macro.u_model.mem[track_addr[6:0]]
  };
  assign ram_word = row_word[track_addr[7]][Width-1:0];

  always_comb begin
    if (rst_ni) begin
      assert (held_q == ram_count + count_t'(in_flight) + count_t'(out_count));
      assert (32'(out_count) + 32'(in_flight) <= 2);
      assert (ram_count <= count_t'(Depth) && wr_ptr == rd_ptr + PtrW'(ram_count));
      if (tracking) begin
        assert (ahead_q < held_q);
        if (ahead_q < count_t'(out_count)) begin
          assert (u_dut.g_ram.out_data_q[ahead_q[0]] == track_q);
        end else if (ahead_q == count_t'(out_count) && in_flight) begin
          assert (u_dut.g_ram.ram_rd_data == track_q);
        end else begin
          assert (ram_word == track_q);
        end
      end
    end
  end

endmodule
