`include "abx_assert.svh"

module abx_cmd_regs
  import abx_pkg::*;
#(
    parameter int unsigned FeatPorts = DefFeatPorts
) (
    input logic clk_i,
    input logic rst_ni,

    // register access
    input  logic                 wr_en_i,
    input  logic [LiteAddrW-1:0] wr_addr_i,
    input  logic [LiteDataW-1:0] wr_data_i,
    input  logic [LiteDataW-1:0] wr_mask_i,
    input  logic [LiteAddrW-1:0] rd_addr_i,
    input  logic                 rd_capture_i,
    output logic [LiteDataW-1:0] rd_data_o,

    // ring register readback
    input logic [NumRings-1:0][31:0] ring_base_lo_i,
    input logic [NumRings-1:0][15:0] ring_base_hi_i,
    input logic [NumRings-1:0][ 4:0] ring_size_i,
    input logic [NumRings-1:0]       ring_enable_i,
    input logic [NumRings-1:0][ 1:0] ring_prio_i,
    input logic [NumRings-1:0][15:0] ring_tail_i,
    input logic [NumRings-1:0][15:0] ring_head_i,

    // status inputs
    input logic                port1_active_i,
    input logic                idle_i,
    input logic [         2:0] jobs_i,
    input logic                inval_busy_i,
    input logic                inval_reg_busy_i,
    input logic                inval_reg_clear_i,
    input logic [NumRings-1:0] aborting_i,

    // job completion
    input logic             done_valid_i,
    input logic             done_ok_i,
    input status_e          done_status_i,
    input err_e             done_err_i,
    input node_t            done_node_i,
    input edge_idx_t        done_edge_i,
    input logic      [ 1:0] done_ring_i,
    input logic      [15:0] done_job_id_i,
    input logic      [15:0] done_ring_index_i,
    input logic             done_irq_en_i,
    input logic             done_fetch_error_i,

    // counter read port
    output logic [CounterIdxW-1:0] cnt_rd_idx_o,
    input  logic [           63:0] cnt_rd_data_i,
    output logic                   cnt_clear_o,

    // setting outputs
    output logic                 port1_enable_o,
    output logic                 inval_reg_o,
    output logic  [        31:0] split_threshold_o,
    output addr_t                cpl_base_o,
    output logic  [         4:0] cpl_size_log2_o,
    output logic                 cpl_size_ok_o,
    output logic  [        15:0] cpl_mask_o,
    output logic  [        15:0] cpl_cons_o,
    output logic                 cpl_reset_o,
    output logic                 cpl_hold_o,
    output logic  [NumRings-1:0] abort_o,
    output logic                 irq_o
);

  // records in slot order
  typedef struct packed {
    logic ok;
    logic irq_en;
    logic fetch_error;
    status_e status;
    err_e err;
    node_t node;
    edge_idx_t edge_num;
    logic [1:0] ring;
    logic [15:0] job_id;
    logic [15:0] ring_index;
  } record_t;

  localparam int unsigned RecordW = $bits(record_t);

  logic wr_global;
  logic [LiteDataW-1:0] wr_cur;
  logic [LiteDataW-1:0] wr_word;
  logic [LiteDataW-1:0] wr_ones;

  logic port1_enable_q;
  logic inval_reg_q;
  logic [31:6] split_q;
  logic [IrqBits-1:0] irq_status_q;
  logic [IrqBits-1:0] irq_enable_q;
  logic irq_q;
  logic err_valid_q;
  logic [1:0] err_ring_q;
  status_e err_status_q;
  err_e err_code_q;
  logic [15:0] err_job_q;
  logic [15:0] err_ring_index_q;
  node_t err_node_q;
  edge_idx_t err_edge_q;
  logic [31:6] cpl_base_lo_q;
  logic [15:0] cpl_base_hi_q;
  logic [4:0] cpl_size_q;
  logic [15:0] cpl_prod_q;
  logic [15:0] cpl_cons_q;
  logic cpl_err_valid_q;
  logic [1:0] cpl_err_ring_q;
  logic [15:0] cpl_err_job_q;
  logic [31:0] hi_latch_q;
  logic cnt_clear_q;
  logic [15:0] cpl_mask;
  logic [15:0] cons_mask;
  logic cpl_size_ok;
  logic cpl_write_ok;
  logic cpl_setup;
  logic err_clear;
  logic cpl_err_clear;
  logic cnt_lo_read;

  record_t done_record;
  logic rec_push_ready;
  logic rec_valid;
  logic rec_pop;
  logic [RecordW-1:0] rec_data;
  record_t rec;
  logic publish;
  logic give_up;
  logic fail;
  logic [$clog2(NumJobs+1)-1:0] unused_rec_count;

  // unused write-one bits
  logic unused_ones;

  assign wr_global = wr_en_i && wr_addr_i[LiteAddrW-1:8] == '0;

  // old value under strobes
  always_comb begin
    case (wr_addr_i)
      RegCtrl: wr_cur = {31'b0, port1_enable_q};
      RegSplit: wr_cur = {split_q, 6'b0};
      RegIrqEnable: wr_cur = {28'b0, irq_enable_q};
      RegCplBaseLo: wr_cur = {cpl_base_lo_q, 6'b0};
      RegCplBaseHi: wr_cur = {16'b0, cpl_base_hi_q};
      RegCplSize: wr_cur = {27'b0, cpl_size_q};
      RegCplCons: wr_cur = {16'b0, cpl_cons_q};
      default: wr_cur = '0;
    endcase
  end

  assign wr_word = (wr_cur & ~wr_mask_i) | (wr_data_i & wr_mask_i);
  assign wr_ones = wr_data_i & wr_mask_i;
  assign unused_ones = ^wr_ones[31:4];
  assign abort_o = (wr_global && wr_addr_i == RegAbort) ? wr_ones[NumRings-1:0] : '0;

  assign cpl_size_ok = cpl_size_q != '0 && cpl_size_q <= 5'd16;
  assign cpl_mask = cpl_size_ok ? 16'(~(17'h1ffff << cpl_size_q)) : 16'h0000;
  assign cons_mask = 16'(~(17'h1ffff << cpl_size_q));

  // completion ring setup while idle
  assign cpl_write_ok = idle_i && ring_enable_i == '0 && !rec_valid;
  assign cpl_setup = wr_global && cpl_write_ok
      && (wr_addr_i == RegCplBaseLo || wr_addr_i == RegCplBaseHi || wr_addr_i == RegCplSize);

  assign err_clear = wr_global && wr_addr_i == RegErrInfo && wr_ones[0];
  assign cpl_err_clear = wr_global && wr_addr_i == RegCplErr && wr_ones[0];
  assign cnt_lo_read = rd_capture_i && rd_addr_i[LiteAddrW-1:8] == RegCounterBase[LiteAddrW-1:8]
      && !rd_addr_i[2];

  // records held behind CPL_ERR
  assign done_record = '{
          ok: done_ok_i,
          irq_en: done_irq_en_i,
          fetch_error: done_fetch_error_i,
          status: done_status_i,
          err: done_err_i,
          node: done_node_i,
          edge_num: done_edge_i,
          ring: done_ring_i,
          job_id: done_job_id_i,
          ring_index: done_ring_index_i
      };

  abx_fifo #(
      .Width(RecordW),
      .Depth(NumJobs)
  ) u_records (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(done_valid_i),
      .push_ready_o(rec_push_ready),
      .push_data_i (done_record),
      .pop_valid_o (rec_valid),
      .pop_ready_i (rec_pop),
      .pop_data_o  (rec_data),
      .count_o     (unused_rec_count)
  );

  assign rec = record_t'(rec_data);

  // clearing CPL_ERR gives up the failed slot at the head. otherwise the head
  // is published, or, if its write failed, loads CPL_ERR and waits.
  assign give_up = cpl_err_valid_q && cpl_err_clear && rec_valid;
  assign publish = !cpl_err_valid_q && rec_valid && rec.ok;
  assign fail = !cpl_err_valid_q && rec_valid && !rec.ok;
  assign rec_pop = give_up || publish;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port1_enable_q   <= FeatPorts > 1;
      inval_reg_q      <= 1'b0;
      split_q          <= 26'(DefSplitThreshold >> 6);
      irq_status_q     <= '0;
      irq_enable_q     <= '0;
      irq_q            <= 1'b0;
      err_valid_q      <= 1'b0;
      err_ring_q       <= '0;
      err_status_q     <= STATUS_OK;
      err_code_q       <= ERR_NONE;
      err_job_q        <= '0;
      err_ring_index_q <= '0;
      err_node_q       <= '0;
      err_edge_q       <= '0;
      cpl_base_lo_q    <= '0;
      cpl_base_hi_q    <= '0;
      cpl_size_q       <= '0;
      cpl_prod_q       <= '0;
      cpl_cons_q       <= '0;
      cpl_err_valid_q  <= 1'b0;
      cpl_err_ring_q   <= '0;
      cpl_err_job_q    <= '0;
      hi_latch_q       <= '0;
      cnt_clear_q      <= 1'b0;
    end else begin
      cnt_clear_q <= 1'b0;

      // software writes
      if (wr_global) begin
        case (wr_addr_i)
          RegCtrl: begin
            if (FeatPorts > 1) begin
              port1_enable_q <= wr_word[0];
            end
            if (wr_ones[1]) begin
              inval_reg_q <= 1'b1;
            end
            cnt_clear_q <= wr_ones[2];
          end
          RegSplit: split_q <= wr_word[31:6];
          RegIrqStatus: irq_status_q <= irq_status_q & ~wr_ones[IrqBits-1:0];
          RegIrqEnable: irq_enable_q <= wr_word[IrqBits-1:0];
          RegErrInfo: begin
            if (wr_ones[0]) begin
              err_valid_q <= 1'b0;
            end
          end
          RegCplBaseLo: begin
            if (cpl_write_ok) begin
              cpl_base_lo_q <= wr_word[31:6];
            end
          end
          RegCplBaseHi: begin
            if (cpl_write_ok) begin
              cpl_base_hi_q <= wr_word[15:0];
            end
          end
          RegCplSize: begin
            if (cpl_write_ok) begin
              cpl_size_q <= wr_word[4:0];
            end
          end
          RegCplCons: cpl_cons_q <= wr_word[15:0] & cons_mask;
          RegCplErr: begin
            if (wr_ones[0]) begin
              cpl_err_valid_q <= 1'b0;
            end
          end
          default: ;
        endcase
      end

      if (inval_reg_clear_i) begin
        inval_reg_q <= 1'b0;
      end

      if (cpl_setup) begin
        cpl_prod_q <= '0;
        cpl_cons_q <= '0;
      end

      // a status set here wins over a clear in the same cycle
      if (done_valid_i && !done_ok_i) begin
        irq_status_q[IrqCplWriteErr] <= 1'b1;
      end
      if (give_up) begin
        cpl_prod_q <= (cpl_prod_q + 16'd1) & cpl_mask;
      end
      if (fail) begin
        cpl_err_valid_q <= 1'b1;
        cpl_err_ring_q  <= rec.ring;
        cpl_err_job_q   <= rec.job_id;
      end
      if (publish) begin
        cpl_prod_q <= (cpl_prod_q + 16'd1) & cpl_mask;
        if (rec.irq_en && !rec.fetch_error) begin
          irq_status_q[IrqDone] <= 1'b1;
        end
        if (rec.status != STATUS_OK) begin
          irq_status_q[IrqError] <= 1'b1;
          if (!err_valid_q || err_clear) begin
            err_valid_q      <= 1'b1;
            err_ring_q       <= rec.ring;
            err_status_q     <= rec.status;
            err_code_q       <= rec.err;
            err_job_q        <= rec.job_id;
            err_ring_index_q <= rec.ring_index;
            err_node_q       <= rec.node;
            err_edge_q       <= rec.edge_num;
          end
        end
        if (rec.fetch_error) begin
          irq_status_q[IrqFetchErr] <= 1'b1;
        end
      end

      irq_q <= |(irq_status_q & irq_enable_q);

      // counter high word latch
      if (wr_global && wr_addr_i == RegCtrl && wr_ones[2]) begin
        hi_latch_q <= '0;
      end else if (cnt_lo_read && rd_addr_i[7:3] < CounterIdxW'(NumCounters)) begin
        hi_latch_q <= cnt_rd_data_i[63:32];
      end
    end
  end

  // read data
  always_comb begin
    logic [1:0] r;

    r = rd_addr_i[6:5];
    rd_data_o = '0;
    if (rd_addr_i[LiteAddrW-1:8] == '0) begin
      case (rd_addr_i)
        RegId: rd_data_o = IdValue;
        RegVersion: rd_data_o = VersionValue;
        RegCtrl: rd_data_o = {30'b0, inval_reg_q || inval_reg_busy_i, port1_enable_q};
        RegStatus: rd_data_o = {24'b0, 1'b0, jobs_i, 1'b0, inval_busy_i, idle_i, port1_active_i};
        RegSplit: rd_data_o = {split_q, 6'b0};
        RegAbort: rd_data_o = {28'b0, aborting_i};
        RegIrqStatus: rd_data_o = {28'b0, irq_status_q};
        RegIrqEnable: rd_data_o = {28'b0, irq_enable_q};
        RegErrInfo:
        rd_data_o = {err_job_q, err_code_q, err_status_q, 1'b0, err_ring_q, err_valid_q};
        RegErrRingIndex: rd_data_o = {16'b0, err_ring_index_q};
        RegErrNode: rd_data_o = err_node_q;
        RegErrEdge: rd_data_o = err_edge_q;
        RegCplBaseLo: rd_data_o = {cpl_base_lo_q, 6'b0};
        RegCplBaseHi: rd_data_o = {16'b0, cpl_base_hi_q};
        RegCplSize: rd_data_o = {27'b0, cpl_size_q};
        RegCplProd: rd_data_o = {16'b0, cpl_prod_q};
        RegCplCons: rd_data_o = {16'b0, cpl_cons_q};
        RegCplErr: rd_data_o = {cpl_err_job_q, 13'b0, cpl_err_ring_q, cpl_err_valid_q};
        default: rd_data_o = '0;
      endcase
    end else if (rd_addr_i[LiteAddrW-1:7] == RegRingBase[LiteAddrW-1:7]) begin
      case (rd_addr_i[4:0])
        RingBaseLo[4:0]: rd_data_o = ring_base_lo_i[r];
        RingBaseHi[4:0]: rd_data_o = {16'b0, ring_base_hi_i[r]};
        RingSize[4:0]: rd_data_o = {27'b0, ring_size_i[r]};
        RingCtrl[4:0]: rd_data_o = {26'b0, ring_prio_i[r], 3'b0, ring_enable_i[r]};
        RingTail[4:0]: rd_data_o = {16'b0, ring_tail_i[r]};
        RingHead[4:0]: rd_data_o = {16'b0, ring_head_i[r]};
        default: rd_data_o = '0;
      endcase
    end else if (rd_addr_i[LiteAddrW-1:8] == RegCounterBase[LiteAddrW-1:8]
                 && rd_addr_i[7:3] < CounterIdxW'(NumCounters)) begin
      rd_data_o = rd_addr_i[2] ? hi_latch_q : cnt_rd_data_i[31:0];
    end
  end

  assign irq_o = irq_q;
  assign port1_enable_o = port1_enable_q;
  assign inval_reg_o = inval_reg_q;
  assign split_threshold_o = (split_q == '0) ? 32'd64 : {split_q, 6'b0};
  assign cpl_base_o = {cpl_base_hi_q, cpl_base_lo_q, 6'b0};
  assign cpl_size_log2_o = cpl_size_q;
  assign cpl_size_ok_o = cpl_size_ok;
  assign cpl_mask_o = cpl_mask;
  assign cpl_cons_o = cpl_cons_q;
  assign cpl_reset_o = cpl_setup;
  assign cpl_hold_o = cpl_err_valid_q || rec_valid;
  assign cnt_rd_idx_o = rd_addr_i[7:3];
  assign cnt_clear_o = cnt_clear_q;

  `ABX_ASSERT_KNOWN(IrqKnown, irq_o)
  `ABX_ASSERT_KNOWN(WriteEnableKnown, wr_en_i)
  `ABX_ASSERT_KNOWN(DoneValidKnown, done_valid_i)
  `ABX_ASSERT_NEVER(RecordQueueFull, done_valid_i && !rec_push_ready)
  `ABX_ASSERT_NEVER(FailedSlotLost, cpl_err_valid_q && !rec_valid)

endmodule
