module abx_axi_rd_mgr_formal
  import abx_pkg::*;
#(
    parameter  int unsigned AddrBits    = 1,
    parameter  int unsigned DestW       = 1,
    parameter  int unsigned IdW         = 3,
    parameter  int unsigned NumIds      = 8,
    parameter  int unsigned BeatsPerReq = 1,
    parameter  int unsigned NumClients  = 2,
    localparam int unsigned ClientW     = (NumClients > 1) ? $clog2(NumClients) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [NumClients-1:0]               req_valid_i,
    input logic [NumClients-1:0][AddrBits-1:0] req_addr_i,
    input logic [NumClients-1:0][   DestW-1:0] req_dest_i,
    input logic                                arready_i,
    input logic                                rvalid_i,
    input logic [       IdW-1:0]               rid_i,
    input logic [           1:0]               rresp_i,

    // free choice, held for the whole run
    input logic [AddrBits-1:0] track_addr,
    input logic [ ClientW-1:0] track_client,
    input logic [   DestW-1:0] track_dest
);

  localparam int unsigned BeatW = (BeatsPerReq > 1) ? $clog2(BeatsPerReq) : 1;

  logic [NumClients-1:0] req_ready;
  logic rsp_valid;
  logic [ClientW-1:0] rsp_client;
  logic [DestW-1:0] rsp_dest;
  logic [BeatW-1:0] rsp_beat;
  logic [IdW-1:0] arid;
  addr_t araddr;
  logic arvalid;
  logic rready;
  logic rlast;
  logic idle;
  addr_t [NumClients-1:0] req_addr;

  // addresses name requests only, so a few low bits are enough
  for (genvar c = 0; c < NumClients; c++) begin : g_req_addr
    assign req_addr[c] = addr_t'(req_addr_i[c]);
  end

  abx_axi_rd_mgr #(
      .DataW      (8),
      .IdW        (IdW),
      .NumIds     (NumIds),
      .NumClients (NumClients),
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
  logic [ClientW-1:0] track_client_q;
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
    assume (32'(track_client) < NumClients);
  end

  // requests hold until taken
  logic [NumClients-1:0] req_wait_q;
  logic [NumClients-1:0][AddrBits-1:0] req_addr_q;
  logic [NumClients-1:0][DestW-1:0] req_dest_q;

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < NumClients; c++) begin
      req_wait_q[c] <= rst_ni && req_valid_i[c] && !req_ready[c];
      req_addr_q[c] <= req_addr_i[c];
      req_dest_q[c] <= req_dest_i[c];
    end
  end

  always_comb begin
    for (int c = 0; c < NumClients; c++) begin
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
  logic [NumClients-1:0] is_track;
  logic track_take;
  logic track_taken_q;
  logic track_issued_q;
  logic [IdW-1:0] track_id_q;
  logic track_back_q;
  logic track_answered_q;
  logic track_rsp;

  always_comb begin
    for (int c = 0; c < NumClients; c++) begin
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

  // invariants that make the proof inductive: every id lies in exactly one
  // place (never used, free list, address queue, outstanding, or in the
  // return stage after its last beat), and the table holds the tracked
  // request's destination while it is in flight
  localparam int unsigned TableW = ClientW + DestW;
  localparam int unsigned ArW = IdW + AddrW;

  logic [IdW-1:0] free_id[NumIds];
  logic [$clog2(NumIds+1)-1:0] free_count;
  logic [$clog2(NumIds)-1:0] free_rd_ptr;
  logic [$clog2(NumIds)-1:0] free_wr_ptr;
  logic [ArW-1:0] ar_entry[2];
  logic [1:0] ar_count;
  logic ar_rd_ptr;
  logic ar_wr_ptr;
  logic [TableW-1:0] table_entry[NumIds];
  logic [$clog2(NumIds+1)-1:0] fresh;
  logic [$clog2(NumIds+1)-1:0] in_use;
  logic first_q;

  assign free_count = u_dut.u_free_ids.count_q;
  assign free_rd_ptr = u_dut.u_free_ids.g_flops.rd_ptr_q;
  assign free_wr_ptr = u_dut.u_free_ids.g_flops.wr_ptr_q;
  assign ar_count = u_dut.u_ar_queue.count_q;
  assign ar_rd_ptr = u_dut.u_ar_queue.g_flops.rd_ptr_q;
  assign ar_wr_ptr = u_dut.u_ar_queue.g_flops.wr_ptr_q;
  assign fresh = u_dut.fresh_q;
  assign in_use = u_dut.in_use_q;

  for (genvar i = 0; i < NumIds; i++) begin : g_free_id
    assign free_id[i] = u_dut.u_free_ids.g_flops.mem_q[i];
    assign table_entry[i] = u_dut.u_id_table.g_flops.mem_q[i];
  end

  for (genvar i = 0; i < 2; i++) begin : g_ar_entry
    assign ar_entry[i] = u_dut.u_ar_queue.g_flops.mem_q[i];
  end

  always_ff @(posedge clk_i) begin
    first_q <= !rst_ni;
  end

  always_comb begin
    if (rst_ni) begin
      logic track_in_queue;
      logic [IdW-1:0] track_queue_id;

      assert (32'(fresh) <= NumIds);
      assert (32'(free_count) <= NumIds);
      assert (32'(free_rd_ptr) < NumIds && 32'(free_wr_ptr) < NumIds);
      assert (32'(free_wr_ptr) == (32'(free_rd_ptr) + 32'(free_count)) % NumIds);
      assert (ar_count <= 2'd2);
      assert (ar_wr_ptr == (ar_rd_ptr ^ ar_count[0]));
      assert (u_dut.rready_q || first_q);
      assert (in_use == fresh - free_count);

      track_in_queue = 1'b0;
      track_queue_id = '0;
      for (int k = 0; k < NumIds; k++) begin
        int places;
        logic [TableW-1:0] pair;
        places = int'(k >= int'(fresh)) + int'(out_q[k])
            + int'(u_dut.beat_q && u_dut.rlast_q && u_dut.rid_q == IdW'(k));
        for (int i = 0; i < NumIds; i++) begin
          if (i < int'(free_count) && free_id[(int'(free_rd_ptr)+i)%NumIds] == IdW'(k)) begin
            places++;
          end
        end
        for (int i = 0; i < 2; i++) begin
          if (i < int'(ar_count) && ar_entry[ar_rd_ptr^1'(i)][ArW-1-:IdW] == IdW'(k)) begin
            places++;
          end
        end
        assert (places == 1);

        // only the tracked request's id holds its destination
        pair = {track_client, track_dest};
        if (places == 1 && k < int'(fresh) && table_entry[k] == pair
            && (out_q[k] || u_dut.beat_q && u_dut.rlast_q && u_dut.rid_q == IdW'(k))) begin
          assert (track_issued_q && !track_answered_q && track_id_q == IdW'(k));
        end
      end

      for (int i = 0; i < 2; i++) begin
        logic [ArW-1:0] word;
        word = ar_entry[ar_rd_ptr^1'(i)];
        assert (32'(word[ArW-1-:IdW]) < NumIds);
        if (i < int'(ar_count) && word[AddrBits-1:0] == track_addr) begin
          assert (!track_in_queue);
          track_in_queue = 1'b1;
          track_queue_id = word[ArW-1-:IdW];
        end
        if (i < int'(ar_count)) begin
          assert (word[AddrW-1:AddrBits] == '0);
        end
      end
      for (int i = 0; i < NumIds; i++) begin
        assert (32'(free_id[i]) < NumIds);
      end

      for (int i = 0; i < 2; i++) begin
        logic [ArW-1:0] word;
        word = ar_entry[ar_rd_ptr^1'(i)];
        if (i < int'(ar_count) && table_entry[word[ArW-1-:IdW]] == {track_client, track_dest}) begin
          assert (word[AddrBits-1:0] == track_addr);
        end
      end

      // ready is offered to the granted client alone, and only with room
      // and a free id for the request it may take. the grant never names a
      // padded input.
      assert (32'(u_dut.grant_q) < NumClients);
      assert (u_dut.ready_q == '0 || u_dut.ready_q == NumClients'(1 << u_dut.grant_q));
      if (u_dut.ready_q != '0) begin
        assert (ar_count <= 2'd1);
        assert (32'(in_use) < NumIds);
      end

      // the tracked request between take and answer
      assert (track_in_queue == (track_taken_q && !track_issued_q));
      if (track_in_queue) begin
        assert (table_entry[track_queue_id] == {track_client, track_dest});
      end
      if (track_issued_q && !track_answered_q) begin
        assert (table_entry[track_id_q] == {track_client, track_dest});
        assert (32'(track_id_q) < NumIds);
        assert (out_q[track_id_q] != track_back_q);
        if (track_back_q) begin
          assert (u_dut.beat_q && u_dut.rlast_q && u_dut.rid_q == track_id_q);
        end
      end
      if (track_issued_q) begin
        assert (track_taken_q);
      end
      if (track_answered_q) begin
        assert (track_back_q);
      end
      if (track_back_q) begin
        assert (track_issued_q);
      end
      if (!track_taken_q) begin
        assert (!track_issued_q);
      end

      // the return stage
      for (int k = 0; k < NumIds; k++) begin
        if (beats_q[k] != '0) begin
          assert (out_q[k]);
        end
      end
      if (u_dut.beat_q) begin
        assert (32'(u_dut.rid_q) < NumIds);
        assert (u_dut.table_rd_data == table_entry[u_dut.rid_q]);
        if (!u_dut.rlast_q) begin
          assert (out_q[u_dut.rid_q]);
        end
      end
    end
  end

  if (BeatsPerReq > 1) begin : g_beat_invariants
    always_comb begin
      if (rst_ni) begin
        for (int k = 0; k < NumIds; k++) begin
          logic [BeatW-1:0] count;
          count = u_dut.g_multi_beat.beat_count_q[k];
          if (u_dut.beat_q && u_dut.rid_q == IdW'(k)) begin
            assert (u_dut.rlast_q == (count == BeatW'(BeatsPerReq - 1)));
            assert (beats_q[k] == (u_dut.rlast_q ? '0 : count + 1'b1));
          end else begin
            assert (beats_q[k] == count);
          end
        end
      end
    end
  end else begin : g_beat_invariants
    always_comb begin
      if (rst_ni) begin
        for (int k = 0; k < NumIds; k++) begin
          assert (beats_q[k] == '0);
        end
        if (u_dut.beat_q) begin
          assert (u_dut.rlast_q);
        end
      end
    end
  end

  // proof obligations
  logic r_fire_q;

  always_ff @(posedge clk_i) begin
    r_fire_q <= rst_ni && r_fire;
  end

  always_comb begin
    if (rst_ni) begin
      // a taken request finds a free id and a place in the address queue,
      // which never holds more than two reads not yet on AR
      if (|(req_valid_i & req_ready)) begin
        assert (u_dut.id_avail && ar_count < 2'd2);
      end
      assert (ar_count <= 2'd2);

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

      // every beat is answered in the next cycle, and nothing else is
      assert (rsp_valid == r_fire_q);

      // no id in use once idle
      if (idle) begin
        assert (out_q == '0);
      end
    end
  end

endmodule
