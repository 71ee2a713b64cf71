module abx_axi_rd_mgr_formal
  import abx_pkg::*;
#(
    parameter int unsigned AddrBits    = 1,
    parameter int unsigned DestW       = 1,
    parameter int unsigned IdW         = 2,
    parameter int unsigned NumIds      = 3,
    parameter int unsigned BeatsPerReq = 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [    1:0]               req_valid_i,
    input logic [    1:0][AddrBits-1:0] req_addr_i,
    input logic [    1:0][   DestW-1:0] req_dest_i,
    input logic                         arready_i,
    input logic                         rvalid_i,
    input logic [IdW-1:0]               rid_i,
    input logic [    1:0]               rresp_i,

    // free choice, held for the whole run
    input logic [AddrBits-1:0] track_addr,
    input logic                track_client,
    input logic [   DestW-1:0] track_dest
);

  localparam int unsigned BeatW = (BeatsPerReq > 1) ? $clog2(BeatsPerReq) : 1;

  logic [1:0] req_ready;
  logic rsp_valid;
  logic rsp_client;
  logic [DestW-1:0] rsp_dest;
  logic [BeatW-1:0] rsp_beat;
  logic [IdW-1:0] arid;
  addr_t araddr;
  logic arvalid;
  logic rready;
  logic rlast;
  logic idle;
  addr_t [1:0] req_addr;

  // addresses name requests only, so a few low bits are enough
  assign req_addr[0] = addr_t'(req_addr_i[0]);
  assign req_addr[1] = addr_t'(req_addr_i[1]);

  abx_axi_rd_mgr #(
      .DataW      (8),
      .IdW        (IdW),
      .NumIds     (NumIds),
      .NumClients (2),
      .DestW      (DestW),
      .BeatsPerReq(BeatsPerReq)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .req_valid_i    (req_valid_i),
      .req_ready_o    (req_ready),
      .req_addr_i     (req_addr),
      .req_dest_i     (req_dest_i),
      .rsp_valid_o    (rsp_valid),
      .rsp_client_o   (rsp_client),
      .rsp_dest_o     (rsp_dest),
      .rsp_beat_o     (rsp_beat),
      .rsp_data_o     (),
      .rsp_err_o      (),
      .idle_o         (idle),
      .beat_o         (),
      .m_axi_arid_o   (arid),
      .m_axi_araddr_o (araddr),
      .m_axi_arlen_o  (),
      .m_axi_arsize_o (),
      .m_axi_arburst_o(),
      .m_axi_arlock_o (),
      .m_axi_arcache_o(),
      .m_axi_arprot_o (),
      .m_axi_arqos_o  (),
      .m_axi_arvalid_o(arvalid),
      .m_axi_arready_i(arready_i),
      .m_axi_rid_i    (rid_i),
      .m_axi_rdata_i  ('0),
      .m_axi_rresp_i  (rresp_i),
      .m_axi_rlast_i  (rlast),
      .m_axi_rvalid_i (rvalid_i),
      .m_axi_rready_o (rready)
  );

  // reset in the first cycle only
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !init_q);
  end

  // the tracked request is the one request that ever carries track_addr
  logic [AddrBits-1:0] track_addr_q;
  logic track_client_q;
  logic [DestW-1:0] track_dest_q;

  always_ff @(posedge clk_i) begin
    track_addr_q   <= track_addr;
    track_client_q <= track_client;
    track_dest_q   <= track_dest;
  end

  always_comb begin
    if (!init_q) begin
      assume (track_addr == track_addr_q && track_client == track_client_q
              && track_dest == track_dest_q);
    end
  end

  // requests hold until taken
  logic [1:0] req_wait_q;
  logic [1:0][AddrBits-1:0] req_addr_q;
  logic [1:0][DestW-1:0] req_dest_q;

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < 2; c++) begin
      req_wait_q[c] <= rst_ni && req_valid_i[c] && !req_ready[c];
      req_addr_q[c] <= req_addr_i[c];
      req_dest_q[c] <= req_dest_i[c];
    end
  end

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      if (req_wait_q[c]) begin
        assume (req_valid_i[c] && req_addr_i[c] == req_addr_q[c] && req_dest_i[c] == req_dest_q[c]);
      end
    end
  end

  // memory: returns only outstanding ids, beats of an id in order
  logic ar_fire;
  logic r_fire;
  logic [NumIds-1:0] out_q;
  logic [NumIds-1:0][BeatW-1:0] beats_q;

  assign ar_fire = arvalid && arready_i;
  assign r_fire  = rvalid_i && rready;
  assign rlast   = beats_q[rid_i] == BeatW'(BeatsPerReq - 1);

  always_comb begin
    if (rvalid_i) begin
      assume (32'(rid_i) < NumIds && out_q[rid_i]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      out_q   <= '0;
      beats_q <= '0;
    end else begin
      if (r_fire) begin
        beats_q[rid_i] <= rlast ? '0 : beats_q[rid_i] + 1'b1;
        if (rlast) begin
          out_q[rid_i] <= 1'b0;
        end
      end
      if (ar_fire) begin
        out_q[arid] <= 1'b1;
      end
    end
  end

  // tracked request: taken, issued, returned, answered
  logic [1:0] is_track;
  logic track_take;
  logic track_taken_q;
  logic track_issued_q;
  logic [IdW-1:0] track_id_q;
  logic track_back_q;
  logic track_answered_q;
  logic track_rsp;

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      is_track[c] = req_valid_i[c] && req_addr_i[c] == track_addr;
      if (req_valid_i[c] && req_addr_i[c] == track_addr) begin
        assume (!track_taken_q && c == int'(track_client) && req_dest_i[c] == track_dest);
      end
      if (req_valid_i[c] && c == int'(track_client) && req_dest_i[c] == track_dest) begin
        assume (req_addr_i[c] == track_addr);
      end
    end
  end

  assign track_take = |(is_track & req_ready);
  assign track_rsp  = rsp_valid && rsp_client == track_client && rsp_dest == track_dest;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      track_taken_q <= 1'b0;
      track_issued_q <= 1'b0;
      track_id_q <= '0;
      track_back_q <= 1'b0;
      track_answered_q <= 1'b0;
    end else begin
      if (track_take) begin
        track_taken_q <= 1'b1;
      end
      if (ar_fire && araddr[AddrBits-1:0] == track_addr) begin
        track_issued_q <= 1'b1;
        track_id_q <= arid;
      end
      if (r_fire && rlast && track_issued_q && rid_i == track_id_q) begin
        track_back_q <= 1'b1;
      end
      if (track_rsp && rsp_beat == BeatW'(BeatsPerReq - 1)) begin
        track_answered_q <= 1'b1;
      end
    end
  end

  // proof obligations
  always_comb begin
    if (rst_ni) begin
      // an id is never issued while outstanding, and stays in range
      if (ar_fire) begin
        assert (32'(arid) < NumIds && !out_q[arid]);
      end

      // the tracked read is issued once, and only after its request was taken
      if (ar_fire && araddr[AddrBits-1:0] == track_addr) begin
        assert (track_taken_q && !track_issued_q);
      end

      // its answer goes to its own destination, once per beat, after the beat
      if (track_rsp) begin
        assert (track_issued_q && !track_answered_q);
      end
      if (track_back_q && !track_answered_q) begin
        assert (track_rsp);
      end

      // no id in use once idle
      if (idle) begin
        assert (out_q == '0);
      end
    end
  end

endmodule
