`include "abx_assert.svh"

module abx_cmd_lite
  import abx_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic [LiteAddrW-1:0] s_axil_awaddr_i,
    input  logic                 s_axil_awvalid_i,
    output logic                 s_axil_awready_o,
    input  logic [LiteDataW-1:0] s_axil_wdata_i,
    input  logic [          3:0] s_axil_wstrb_i,
    input  logic                 s_axil_wvalid_i,
    output logic                 s_axil_wready_o,
    output logic [          1:0] s_axil_bresp_o,
    output logic                 s_axil_bvalid_o,
    input  logic                 s_axil_bready_i,
    input  logic [LiteAddrW-1:0] s_axil_araddr_i,
    input  logic                 s_axil_arvalid_i,
    output logic                 s_axil_arready_o,
    output logic [LiteDataW-1:0] s_axil_rdata_o,
    output logic [          1:0] s_axil_rresp_o,
    output logic                 s_axil_rvalid_o,
    input  logic                 s_axil_rready_i,

    // register write port
    output logic                 wr_en_o,
    output logic [LiteAddrW-1:0] wr_addr_o,
    output logic [LiteDataW-1:0] wr_data_o,
    output logic [LiteDataW-1:0] wr_mask_o,

    // register read, address held from the cycle after AR until capture
    output logic [LiteAddrW-1:0] rd_addr_o,
    output logic                 rd_capture_o,
    input  logic [LiteDataW-1:0] rd_data_i
);

  typedef enum logic [1:0] {
    RD_IDLE    = 2'd0,
    RD_ADDR    = 2'd1,
    RD_CAPTURE = 2'd2,
    RD_RESP    = 2'd3
  } rd_state_e;

  // ready outputs stay low until the first cycle after reset
  logic live_q;

  logic aw_full_q;
  logic [LiteAddrW-1:2] aw_addr_q;
  logic w_full_q;
  logic [LiteDataW-1:0] w_data_q;
  logic [3:0] w_strb_q;
  logic b_valid_q;

  rd_state_e rd_state_q;
  logic [LiteAddrW-1:2] ar_addr_q;
  logic [LiteDataW-1:0] r_data_q;

  logic aw_take;
  logic w_take;
  logic ar_take;
  logic do_write;

  // low address bits unused
  logic unused_low_addr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  assign unused_low_addr = ^{s_axil_awaddr_i[1:0], s_axil_araddr_i[1:0]};

  // independent write channels
  assign s_axil_awready_o = live_q && !aw_full_q;
  assign s_axil_wready_o = live_q && !w_full_q;
  assign aw_take = s_axil_awvalid_i && s_axil_awready_o;
  assign w_take = s_axil_wvalid_i && s_axil_wready_o;
  assign do_write = aw_full_q && w_full_q && !b_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_full_q <= 1'b0;
      aw_addr_q <= '0;
      w_full_q  <= 1'b0;
      w_data_q  <= '0;
      w_strb_q  <= '0;
      b_valid_q <= 1'b0;
    end else begin
      if (aw_take) begin
        aw_full_q <= 1'b1;
        aw_addr_q <= s_axil_awaddr_i[LiteAddrW-1:2];
      end else if (do_write) begin
        aw_full_q <= 1'b0;
      end

      if (w_take) begin
        w_full_q <= 1'b1;
        w_data_q <= s_axil_wdata_i;
        w_strb_q <= s_axil_wstrb_i;
      end else if (do_write) begin
        w_full_q <= 1'b0;
      end

      if (do_write) begin
        b_valid_q <= 1'b1;
      end else if (s_axil_bready_i) begin
        b_valid_q <= 1'b0;
      end
    end
  end

  assign wr_en_o   = do_write;
  assign wr_addr_o = {aw_addr_q, 2'b00};
  assign wr_data_o = w_data_q;
  for (genvar b = 0; b < 4; b++) begin : g_mask
    assign wr_mask_o[8*b+:8] = {8{w_strb_q[b]}};
  end

  assign s_axil_bvalid_o = b_valid_q;
  assign s_axil_bresp_o = 2'b00;

  // read channel
  assign s_axil_arready_o = live_q && rd_state_q == RD_IDLE;
  assign ar_take = s_axil_arvalid_i && s_axil_arready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_state_q <= RD_IDLE;
      ar_addr_q  <= '0;
      r_data_q   <= '0;
    end else begin
      case (rd_state_q)
        RD_IDLE: begin
          if (ar_take) begin
            ar_addr_q  <= s_axil_araddr_i[LiteAddrW-1:2];
            rd_state_q <= RD_ADDR;
          end
        end
        RD_ADDR: begin
          rd_state_q <= RD_CAPTURE;
        end
        RD_CAPTURE: begin
          r_data_q   <= rd_data_i;
          rd_state_q <= RD_RESP;
        end
        RD_RESP: begin
          if (s_axil_rready_i) begin
            rd_state_q <= RD_IDLE;
          end
        end
        default: rd_state_q <= RD_IDLE;
      endcase
    end
  end

  assign rd_addr_o = {ar_addr_q, 2'b00};
  assign rd_capture_o = rd_state_q == RD_CAPTURE;
  assign s_axil_rvalid_o = rd_state_q == RD_RESP;
  assign s_axil_rdata_o = r_data_q;
  assign s_axil_rresp_o = 2'b00;

  `ABX_ASSERT_HANDSHAKE(BHeld, s_axil_bvalid_o, s_axil_bready_i, s_axil_bresp_o)
  `ABX_ASSERT_HANDSHAKE(RHeld, s_axil_rvalid_o, s_axil_rready_i, s_axil_rdata_o)
  `ABX_ASSERT_NEVER(WriteWithoutBoth, wr_en_o && !(aw_full_q && w_full_q))
  `ABX_ASSERT_KNOWN(AwValidKnown, s_axil_awvalid_i)
  `ABX_ASSERT_KNOWN(WValidKnown, s_axil_wvalid_i)
  `ABX_ASSERT_KNOWN(ArValidKnown, s_axil_arvalid_i)

endmodule
