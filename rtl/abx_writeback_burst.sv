`include "abx_assert.svh"

module abx_writeback_burst
  import abx_pkg::*;
#(
    parameter  int unsigned MaxBeats   = 16,
    parameter  int unsigned LineDepth  = 64,
    parameter  int unsigned BurstDepth = 8,
    localparam int unsigned LineAddrW  = AddrW - 6,
    localparam int unsigned LenW       = $clog2(MaxBeats),
    localparam int unsigned BurstRowsW = 10
) (
    input logic clk_i,
    input logic rst_ni,

    // combined line input
    input  logic                     line_valid_i,
    output logic                     line_ready_o,
    input  logic                     line_end_i,
    input  job_tag_t                 line_tag_i,
    input  logic     [LineAddrW-1:0] line_addr_i,
    input  line_t                    line_data_i,
    input  logic     [LineBytes-1:0] line_strb_i,
    input  logic     [          5:0] line_rows_i,
    input  node_t                    line_node_i,
    input  logic                     line_mid_i,

    // ordered bursts and ends
    output logic                      burst_valid_o,
    input  logic                      burst_ready_i,
    output logic                      burst_end_o,
    output job_tag_t                  burst_tag_o,
    output logic     [ LineAddrW-1:0] burst_line_o,
    output logic     [      LenW-1:0] burst_len_o,
    output logic     [BurstRowsW-1:0] burst_rows_o,
    output node_t                     burst_node_o,
    output logic                      burst_mid_o,

    // closed burst data
    output logic                  data_valid_o,
    input  logic                  data_ready_i,
    output line_t                 data_o,
    output logic  [LineBytes-1:0] strb_o
);

  localparam int unsigned EntryW = 1 + JobTagW + LineAddrW + LenW + BurstRowsW + 32 + 1;
  localparam int unsigned DataW = LineW + LineBytes;

  // open line run
  logic run_valid_q;
  job_tag_t run_tag_q;
  logic [LineAddrW-1:0] run_line_q;
  logic [LineAddrW-1:0] run_last_q;
  logic [LenW-1:0] run_len_q;
  logic [BurstRowsW-1:0] run_rows_q;
  node_t run_node_q;
  logic run_mid_q;

  logic extend;
  logic close_full;
  logic push_burst;
  logic push_line;
  logic [EntryW-1:0] push_entry;
  logic [EntryW-1:0] pop_entry;
  logic burst_push_ready;
  logic data_push_ready;
  logic take_line;
  logic [$clog2(BurstDepth+1)-1:0] unused_burst_count;
  logic [$clog2(LineDepth+1)-1:0] unused_line_count;

  // only the MaxBeats end of a run is known before the next line arrives,
  // so the other ends close the run when that line or the end token shows up
  assign extend = run_valid_q && run_tag_q == line_tag_i
      && line_addr_i[LineAddrW-1:6] == run_last_q[LineAddrW-1:6]
      && line_addr_i[5:0] == run_last_q[5:0] + 6'd1 && line_addr_i[5:0] != '0;
  assign close_full = extend && run_len_q == LenW'(MaxBeats - 2);

  assign line_ready_o = line_end_i ? burst_push_ready && !run_valid_q
      : data_push_ready && burst_push_ready;
  assign take_line = line_valid_i && !line_end_i && line_ready_o;

  assign push_line = take_line;

  always_comb begin
    push_burst = 1'b0;
    push_entry = '0;
    if (line_valid_i && burst_push_ready) begin
      if (line_end_i) begin
        push_burst = 1'b1;
        push_entry = run_valid_q
            ? {1'b0, run_tag_q, run_line_q, run_len_q, run_rows_q, run_node_q, run_mid_q}
            : {1'b1, line_tag_i, LineAddrW'(0), LenW'(0), BurstRowsW'(0), 32'd0, 1'b0};
      end else if (take_line && close_full) begin
        push_burst = 1'b1;
        push_entry = {
          1'b0,
          run_tag_q,
          run_line_q,
          LenW'(run_len_q + 1'b1),
          BurstRowsW'(run_rows_q + BurstRowsW'(line_rows_i)),
          run_node_q,
          run_mid_q
        };
      end else if (take_line && run_valid_q && !extend) begin
        push_burst = 1'b1;
        push_entry = {1'b0, run_tag_q, run_line_q, run_len_q, run_rows_q, run_node_q, run_mid_q};
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_valid_q <= 1'b0;
      run_tag_q   <= '0;
      run_line_q  <= '0;
      run_last_q  <= '0;
      run_len_q   <= '0;
      run_rows_q  <= '0;
      run_node_q  <= '0;
      run_mid_q   <= 1'b0;
    end else begin
      if (line_valid_i && line_end_i && burst_push_ready) begin
        run_valid_q <= 1'b0;
      end else if (take_line) begin
        if (close_full) begin
          run_valid_q <= 1'b0;
        end else if (extend) begin
          run_last_q <= line_addr_i;
          run_len_q  <= run_len_q + 1'b1;
          run_rows_q <= run_rows_q + BurstRowsW'(line_rows_i);
        end else begin
          run_valid_q <= 1'b1;
          run_tag_q   <= line_tag_i;
          run_line_q  <= line_addr_i;
          run_last_q  <= line_addr_i;
          run_len_q   <= '0;
          run_rows_q  <= BurstRowsW'(line_rows_i);
          run_node_q  <= line_node_i;
          run_mid_q   <= line_mid_i;
        end
      end
    end
  end

  abx_fifo #(
      .Width(EntryW),
      .Depth(BurstDepth)
  ) u_bursts (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(push_burst),
      .push_ready_o(burst_push_ready),
      .push_data_i (push_entry),
      .pop_valid_o (burst_valid_o),
      .pop_ready_i (burst_ready_i),
      .pop_data_o  (pop_entry),
      .count_o     (unused_burst_count)
  );

  assign {burst_end_o, burst_tag_o, burst_line_o, burst_len_o, burst_rows_o, burst_node_o,
          burst_mid_o} = pop_entry;

  abx_fifo #(
      .Width(DataW),
      .Depth(LineDepth)
  ) u_lines (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(push_line),
      .push_ready_o(data_push_ready),
      .push_data_i ({line_strb_i, line_data_i}),
      .pop_valid_o (data_valid_o),
      .pop_ready_i (data_ready_i),
      .pop_data_o  ({strb_o, data_o}),
      .count_o     (unused_line_count)
  );

  `ABX_ASSERT_NEVER(RunTooLong, run_valid_q && run_len_q > LenW'(MaxBeats - 2))
  `ABX_ASSERT_NEVER(RunCrossesPage, run_valid_q && run_line_q[5:0] > run_last_q[5:0])
  `ABX_ASSERT_IMPLIES(RunLengthAgrees, run_valid_q,
                      run_last_q - run_line_q == LineAddrW'(run_len_q))

endmodule
