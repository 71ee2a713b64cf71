module abx_tb_top
  import abx_pkg::*;
#(
    parameter int unsigned DEST_SLOTS = DefDestSlots,
    parameter int unsigned CACHE_KB = DefCacheKb,
    parameter int unsigned FEAT_OUTSTANDING = DefFeatOutstanding,
    parameter int unsigned FEAT_PORTS = DefFeatPorts
) (
    input logic clk,
    input logic rst_n,
    input logic [LiteAddrW-1:0] s_axil_awaddr,
    input logic [2:0] s_axil_awprot,
    input logic s_axil_awvalid,
    output logic s_axil_awready,
    input logic [LiteDataW-1:0] s_axil_wdata,
    input logic [3:0] s_axil_wstrb,
    input logic s_axil_wvalid,
    output logic s_axil_wready,
    output logic [1:0] s_axil_bresp,
    output logic s_axil_bvalid,
    input logic s_axil_bready,
    input logic [LiteAddrW-1:0] s_axil_araddr,
    input logic [2:0] s_axil_arprot,
    input logic s_axil_arvalid,
    output logic s_axil_arready,
    output logic [LiteDataW-1:0] s_axil_rdata,
    output logic [1:0] s_axil_rresp,
    output logic s_axil_rvalid,
    input logic s_axil_rready,
    output logic [DescIdW-1:0] m_axi_desc_arid,
    output addr_t m_axi_desc_araddr,
    output logic [7:0] m_axi_desc_arlen,
    output logic [2:0] m_axi_desc_arsize,
    output logic [1:0] m_axi_desc_arburst,
    output logic m_axi_desc_arlock,
    output logic [3:0] m_axi_desc_arcache,
    output logic [2:0] m_axi_desc_arprot,
    output logic [3:0] m_axi_desc_arqos,
    output logic m_axi_desc_arvalid,
    input logic m_axi_desc_arready,
    input logic [DescIdW-1:0] m_axi_desc_rid,
    input logic [DescDataW-1:0] m_axi_desc_rdata,
    input logic [1:0] m_axi_desc_rresp,
    input logic m_axi_desc_rlast,
    input logic m_axi_desc_rvalid,
    output logic m_axi_desc_rready,
    output logic [FeatIdW-1:0] m_axi_feat0_arid,
    output addr_t m_axi_feat0_araddr,
    output logic [7:0] m_axi_feat0_arlen,
    output logic [2:0] m_axi_feat0_arsize,
    output logic [1:0] m_axi_feat0_arburst,
    output logic m_axi_feat0_arlock,
    output logic [3:0] m_axi_feat0_arcache,
    output logic [2:0] m_axi_feat0_arprot,
    output logic [3:0] m_axi_feat0_arqos,
    output logic m_axi_feat0_arvalid,
    input logic m_axi_feat0_arready,
    input logic [FeatIdW-1:0] m_axi_feat0_rid,
    input line_t m_axi_feat0_rdata,
    input logic [1:0] m_axi_feat0_rresp,
    input logic m_axi_feat0_rlast,
    input logic m_axi_feat0_rvalid,
    output logic m_axi_feat0_rready,
    output logic [FeatIdW-1:0] m_axi_feat1_arid,
    output addr_t m_axi_feat1_araddr,
    output logic [7:0] m_axi_feat1_arlen,
    output logic [2:0] m_axi_feat1_arsize,
    output logic [1:0] m_axi_feat1_arburst,
    output logic m_axi_feat1_arlock,
    output logic [3:0] m_axi_feat1_arcache,
    output logic [2:0] m_axi_feat1_arprot,
    output logic [3:0] m_axi_feat1_arqos,
    output logic m_axi_feat1_arvalid,
    input logic m_axi_feat1_arready,
    input logic [FeatIdW-1:0] m_axi_feat1_rid,
    input line_t m_axi_feat1_rdata,
    input logic [1:0] m_axi_feat1_rresp,
    input logic m_axi_feat1_rlast,
    input logic m_axi_feat1_rvalid,
    output logic m_axi_feat1_rready,
    output logic [OutIdW-1:0] m_axi_out_awid,
    output addr_t m_axi_out_awaddr,
    output logic [7:0] m_axi_out_awlen,
    output logic [2:0] m_axi_out_awsize,
    output logic [1:0] m_axi_out_awburst,
    output logic m_axi_out_awlock,
    output logic [3:0] m_axi_out_awcache,
    output logic [2:0] m_axi_out_awprot,
    output logic [3:0] m_axi_out_awqos,
    output logic m_axi_out_awvalid,
    input logic m_axi_out_awready,
    output line_t m_axi_out_wdata,
    output logic [63:0] m_axi_out_wstrb,
    output logic m_axi_out_wlast,
    output logic m_axi_out_wvalid,
    input logic m_axi_out_wready,
    input logic [OutIdW-1:0] m_axi_out_bid,
    input logic [1:0] m_axi_out_bresp,
    input logic m_axi_out_bvalid,
    output logic m_axi_out_bready,
    output logic irq
);

  // a synthesized netlist has its build fixed and no parameters
`ifdef ABX_NETLIST
  abx_top u_dut (
`else
  abx_top #(
      .DEST_SLOTS(DEST_SLOTS),
      .CACHE_KB(CACHE_KB),
      .FEAT_OUTSTANDING(FEAT_OUTSTANDING),
      .FEAT_PORTS(FEAT_PORTS)
  ) u_dut (
`endif
      .clk_i(clk),
      .rst_ni(rst_n),
      .s_axil_awaddr_i(s_axil_awaddr),
      .s_axil_awprot_i(s_axil_awprot),
      .s_axil_awvalid_i(s_axil_awvalid),
      .s_axil_awready_o(s_axil_awready),
      .s_axil_wdata_i(s_axil_wdata),
      .s_axil_wstrb_i(s_axil_wstrb),
      .s_axil_wvalid_i(s_axil_wvalid),
      .s_axil_wready_o(s_axil_wready),
      .s_axil_bresp_o(s_axil_bresp),
      .s_axil_bvalid_o(s_axil_bvalid),
      .s_axil_bready_i(s_axil_bready),
      .s_axil_araddr_i(s_axil_araddr),
      .s_axil_arprot_i(s_axil_arprot),
      .s_axil_arvalid_i(s_axil_arvalid),
      .s_axil_arready_o(s_axil_arready),
      .s_axil_rdata_o(s_axil_rdata),
      .s_axil_rresp_o(s_axil_rresp),
      .s_axil_rvalid_o(s_axil_rvalid),
      .s_axil_rready_i(s_axil_rready),
      .m_axi_desc_arid_o(m_axi_desc_arid),
      .m_axi_desc_araddr_o(m_axi_desc_araddr),
      .m_axi_desc_arlen_o(m_axi_desc_arlen),
      .m_axi_desc_arsize_o(m_axi_desc_arsize),
      .m_axi_desc_arburst_o(m_axi_desc_arburst),
      .m_axi_desc_arlock_o(m_axi_desc_arlock),
      .m_axi_desc_arcache_o(m_axi_desc_arcache),
      .m_axi_desc_arprot_o(m_axi_desc_arprot),
      .m_axi_desc_arqos_o(m_axi_desc_arqos),
      .m_axi_desc_arvalid_o(m_axi_desc_arvalid),
      .m_axi_desc_arready_i(m_axi_desc_arready),
      .m_axi_desc_rid_i(m_axi_desc_rid),
      .m_axi_desc_rdata_i(m_axi_desc_rdata),
      .m_axi_desc_rresp_i(m_axi_desc_rresp),
      .m_axi_desc_rlast_i(m_axi_desc_rlast),
      .m_axi_desc_rvalid_i(m_axi_desc_rvalid),
      .m_axi_desc_rready_o(m_axi_desc_rready),
      .m_axi_feat0_arid_o(m_axi_feat0_arid),
      .m_axi_feat0_araddr_o(m_axi_feat0_araddr),
      .m_axi_feat0_arlen_o(m_axi_feat0_arlen),
      .m_axi_feat0_arsize_o(m_axi_feat0_arsize),
      .m_axi_feat0_arburst_o(m_axi_feat0_arburst),
      .m_axi_feat0_arlock_o(m_axi_feat0_arlock),
      .m_axi_feat0_arcache_o(m_axi_feat0_arcache),
      .m_axi_feat0_arprot_o(m_axi_feat0_arprot),
      .m_axi_feat0_arqos_o(m_axi_feat0_arqos),
      .m_axi_feat0_arvalid_o(m_axi_feat0_arvalid),
      .m_axi_feat0_arready_i(m_axi_feat0_arready),
      .m_axi_feat0_rid_i(m_axi_feat0_rid),
      .m_axi_feat0_rdata_i(m_axi_feat0_rdata),
      .m_axi_feat0_rresp_i(m_axi_feat0_rresp),
      .m_axi_feat0_rlast_i(m_axi_feat0_rlast),
      .m_axi_feat0_rvalid_i(m_axi_feat0_rvalid),
      .m_axi_feat0_rready_o(m_axi_feat0_rready),
      .m_axi_feat1_arid_o(m_axi_feat1_arid),
      .m_axi_feat1_araddr_o(m_axi_feat1_araddr),
      .m_axi_feat1_arlen_o(m_axi_feat1_arlen),
      .m_axi_feat1_arsize_o(m_axi_feat1_arsize),
      .m_axi_feat1_arburst_o(m_axi_feat1_arburst),
      .m_axi_feat1_arlock_o(m_axi_feat1_arlock),
      .m_axi_feat1_arcache_o(m_axi_feat1_arcache),
      .m_axi_feat1_arprot_o(m_axi_feat1_arprot),
      .m_axi_feat1_arqos_o(m_axi_feat1_arqos),
      .m_axi_feat1_arvalid_o(m_axi_feat1_arvalid),
      .m_axi_feat1_arready_i(m_axi_feat1_arready),
      .m_axi_feat1_rid_i(m_axi_feat1_rid),
      .m_axi_feat1_rdata_i(m_axi_feat1_rdata),
      .m_axi_feat1_rresp_i(m_axi_feat1_rresp),
      .m_axi_feat1_rlast_i(m_axi_feat1_rlast),
      .m_axi_feat1_rvalid_i(m_axi_feat1_rvalid),
      .m_axi_feat1_rready_o(m_axi_feat1_rready),
      .m_axi_out_awid_o(m_axi_out_awid),
      .m_axi_out_awaddr_o(m_axi_out_awaddr),
      .m_axi_out_awlen_o(m_axi_out_awlen),
      .m_axi_out_awsize_o(m_axi_out_awsize),
      .m_axi_out_awburst_o(m_axi_out_awburst),
      .m_axi_out_awlock_o(m_axi_out_awlock),
      .m_axi_out_awcache_o(m_axi_out_awcache),
      .m_axi_out_awprot_o(m_axi_out_awprot),
      .m_axi_out_awqos_o(m_axi_out_awqos),
      .m_axi_out_awvalid_o(m_axi_out_awvalid),
      .m_axi_out_awready_i(m_axi_out_awready),
      .m_axi_out_wdata_o(m_axi_out_wdata),
      .m_axi_out_wstrb_o(m_axi_out_wstrb),
      .m_axi_out_wlast_o(m_axi_out_wlast),
      .m_axi_out_wvalid_o(m_axi_out_wvalid),
      .m_axi_out_wready_i(m_axi_out_wready),
      .m_axi_out_bid_i(m_axi_out_bid),
      .m_axi_out_bresp_i(m_axi_out_bresp),
      .m_axi_out_bvalid_i(m_axi_out_bvalid),
      .m_axi_out_bready_o(m_axi_out_bready),
      .irq_o(irq)
  );

  // every channel holds its transfer while it is stalled
  localparam int unsigned HoldChannels = 14;

  logic [HoldChannels-1:0] hold_broken;

  abx_tb_hold_check #(
      .Width($bits({s_axil_awaddr, s_axil_awprot})),
      .Channel("s_axil_aw")
  ) u_hold_s_axil_aw (
      .clk(clk),
      .rst_n(rst_n),
      .valid(s_axil_awvalid),
      .ready(s_axil_awready),
      .payload({s_axil_awaddr, s_axil_awprot}),
      .broken(hold_broken[0])
  );

  abx_tb_hold_check #(
      .Width($bits({s_axil_wdata, s_axil_wstrb})),
      .Channel("s_axil_w")
  ) u_hold_s_axil_w (
      .clk(clk),
      .rst_n(rst_n),
      .valid(s_axil_wvalid),
      .ready(s_axil_wready),
      .payload({s_axil_wdata, s_axil_wstrb}),
      .broken(hold_broken[1])
  );

  abx_tb_hold_check #(
      .Width($bits({s_axil_bresp})),
      .Channel("s_axil_b")
  ) u_hold_s_axil_b (
      .clk(clk),
      .rst_n(rst_n),
      .valid(s_axil_bvalid),
      .ready(s_axil_bready),
      .payload({s_axil_bresp}),
      .broken(hold_broken[2])
  );

  abx_tb_hold_check #(
      .Width($bits({s_axil_araddr, s_axil_arprot})),
      .Channel("s_axil_ar")
  ) u_hold_s_axil_ar (
      .clk(clk),
      .rst_n(rst_n),
      .valid(s_axil_arvalid),
      .ready(s_axil_arready),
      .payload({s_axil_araddr, s_axil_arprot}),
      .broken(hold_broken[3])
  );

  abx_tb_hold_check #(
      .Width($bits({s_axil_rdata, s_axil_rresp})),
      .Channel("s_axil_r")
  ) u_hold_s_axil_r (
      .clk(clk),
      .rst_n(rst_n),
      .valid(s_axil_rvalid),
      .ready(s_axil_rready),
      .payload({s_axil_rdata, s_axil_rresp}),
      .broken(hold_broken[4])
  );

  abx_tb_hold_check #(
      .Width($bits({m_axi_desc_arid, m_axi_desc_araddr, m_axi_desc_arlen, m_axi_desc_arsize, m_axi_desc_arburst, m_axi_desc_arlock, m_axi_desc_arcache, m_axi_desc_arprot, m_axi_desc_arqos})),
      .Channel("m_axi_desc_ar")
  ) u_hold_m_axi_desc_ar (
      .clk(clk),
      .rst_n(rst_n),
      .valid(m_axi_desc_arvalid),
      .ready(m_axi_desc_arready),
      .payload({m_axi_desc_arid, m_axi_desc_araddr, m_axi_desc_arlen, m_axi_desc_arsize, m_axi_desc_arburst, m_axi_desc_arlock, m_axi_desc_arcache, m_axi_desc_arprot, m_axi_desc_arqos}),
      .broken(hold_broken[5])
  );

  abx_tb_hold_check #(
      .Width($bits({m_axi_desc_rid, m_axi_desc_rdata, m_axi_desc_rresp, m_axi_desc_rlast})),
      .Channel("m_axi_desc_r")
  ) u_hold_m_axi_desc_r (
      .clk(clk),
      .rst_n(rst_n),
      .valid(m_axi_desc_rvalid),
      .ready(m_axi_desc_rready),
      .payload({m_axi_desc_rid, m_axi_desc_rdata, m_axi_desc_rresp, m_axi_desc_rlast}),
      .broken(hold_broken[6])
  );

  abx_tb_hold_check #(
      .Width($bits({m_axi_feat0_arid, m_axi_feat0_araddr, m_axi_feat0_arlen, m_axi_feat0_arsize, m_axi_feat0_arburst, m_axi_feat0_arlock, m_axi_feat0_arcache, m_axi_feat0_arprot, m_axi_feat0_arqos})),
      .Channel("m_axi_feat0_ar")
  ) u_hold_m_axi_feat0_ar (
      .clk(clk),
      .rst_n(rst_n),
      .valid(m_axi_feat0_arvalid),
      .ready(m_axi_feat0_arready),
      .payload({m_axi_feat0_arid, m_axi_feat0_araddr, m_axi_feat0_arlen, m_axi_feat0_arsize, m_axi_feat0_arburst, m_axi_feat0_arlock, m_axi_feat0_arcache, m_axi_feat0_arprot, m_axi_feat0_arqos}),
      .broken(hold_broken[7])
  );

  abx_tb_hold_check #(
      .Width($bits({m_axi_feat0_rid, m_axi_feat0_rdata, m_axi_feat0_rresp, m_axi_feat0_rlast})),
      .Channel("m_axi_feat0_r")
  ) u_hold_m_axi_feat0_r (
      .clk(clk),
      .rst_n(rst_n),
      .valid(m_axi_feat0_rvalid),
      .ready(m_axi_feat0_rready),
      .payload({m_axi_feat0_rid, m_axi_feat0_rdata, m_axi_feat0_rresp, m_axi_feat0_rlast}),
      .broken(hold_broken[8])
  );

  abx_tb_hold_check #(
      .Width($bits({m_axi_feat1_arid, m_axi_feat1_araddr, m_axi_feat1_arlen, m_axi_feat1_arsize, m_axi_feat1_arburst, m_axi_feat1_arlock, m_axi_feat1_arcache, m_axi_feat1_arprot, m_axi_feat1_arqos})),
      .Channel("m_axi_feat1_ar")
  ) u_hold_m_axi_feat1_ar (
      .clk(clk),
      .rst_n(rst_n),
      .valid(m_axi_feat1_arvalid),
      .ready(m_axi_feat1_arready),
      .payload({m_axi_feat1_arid, m_axi_feat1_araddr, m_axi_feat1_arlen, m_axi_feat1_arsize, m_axi_feat1_arburst, m_axi_feat1_arlock, m_axi_feat1_arcache, m_axi_feat1_arprot, m_axi_feat1_arqos}),
      .broken(hold_broken[9])
  );

  abx_tb_hold_check #(
      .Width($bits({m_axi_feat1_rid, m_axi_feat1_rdata, m_axi_feat1_rresp, m_axi_feat1_rlast})),
      .Channel("m_axi_feat1_r")
  ) u_hold_m_axi_feat1_r (
      .clk(clk),
      .rst_n(rst_n),
      .valid(m_axi_feat1_rvalid),
      .ready(m_axi_feat1_rready),
      .payload({m_axi_feat1_rid, m_axi_feat1_rdata, m_axi_feat1_rresp, m_axi_feat1_rlast}),
      .broken(hold_broken[10])
  );

  abx_tb_hold_check #(
      .Width($bits({m_axi_out_awid, m_axi_out_awaddr, m_axi_out_awlen, m_axi_out_awsize, m_axi_out_awburst, m_axi_out_awlock, m_axi_out_awcache, m_axi_out_awprot, m_axi_out_awqos})),
      .Channel("m_axi_out_aw")
  ) u_hold_m_axi_out_aw (
      .clk(clk),
      .rst_n(rst_n),
      .valid(m_axi_out_awvalid),
      .ready(m_axi_out_awready),
      .payload({m_axi_out_awid, m_axi_out_awaddr, m_axi_out_awlen, m_axi_out_awsize, m_axi_out_awburst, m_axi_out_awlock, m_axi_out_awcache, m_axi_out_awprot, m_axi_out_awqos}),
      .broken(hold_broken[11])
  );

  abx_tb_hold_check #(
      .Width($bits({m_axi_out_wdata, m_axi_out_wstrb, m_axi_out_wlast})),
      .Channel("m_axi_out_w")
  ) u_hold_m_axi_out_w (
      .clk(clk),
      .rst_n(rst_n),
      .valid(m_axi_out_wvalid),
      .ready(m_axi_out_wready),
      .payload({m_axi_out_wdata, m_axi_out_wstrb, m_axi_out_wlast}),
      .broken(hold_broken[12])
  );

  abx_tb_hold_check #(
      .Width($bits({m_axi_out_bid, m_axi_out_bresp})),
      .Channel("m_axi_out_b")
  ) u_hold_m_axi_out_b (
      .clk(clk),
      .rst_n(rst_n),
      .valid(m_axi_out_bvalid),
      .ready(m_axi_out_bready),
      .payload({m_axi_out_bid, m_axi_out_bresp}),
      .broken(hold_broken[13])
  );

endmodule
