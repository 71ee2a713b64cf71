`include "abx_assert.svh"

module abx_axi_rd_mgr
  import abx_pkg::*;
#(
    parameter  int unsigned DataW       = 512,
    parameter  int unsigned IdW         = 8,
    parameter  int unsigned NumIds      = 192,
    parameter  int unsigned NumClients  = 2,
    parameter  int unsigned DestW       = 11,
    parameter  int unsigned BeatsPerReq = 1,
    localparam int unsigned ClientW     = (NumClients > 1) ? $clog2(NumClients) : 1,
    localparam int unsigned BeatW       = (BeatsPerReq > 1) ? $clog2(BeatsPerReq) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // client requests
    input  logic  [NumClients-1:0]            req_valid_i,
    output logic  [NumClients-1:0]            req_ready_o,
    input  addr_t [NumClients-1:0]            req_addr_i,
    input  logic  [NumClients-1:0][DestW-1:0] req_dest_i,

    // responses, one per R beat
    output logic               rsp_valid_o,
    output logic [ClientW-1:0] rsp_client_o,
    output logic [  DestW-1:0] rsp_dest_o,
    output logic [  BeatW-1:0] rsp_beat_o,
    output logic [  DataW-1:0] rsp_data_o,
    output logic               rsp_err_o,

    output logic idle_o,
    output logic beat_o,

    // AXI4 read manager
    output logic  [  IdW-1:0] m_axi_arid_o,
    output addr_t             m_axi_araddr_o,
    output logic  [      7:0] m_axi_arlen_o,
    output logic  [      2:0] m_axi_arsize_o,
    output logic  [      1:0] m_axi_arburst_o,
    output logic              m_axi_arlock_o,
    output logic  [      3:0] m_axi_arcache_o,
    output logic  [      2:0] m_axi_arprot_o,
    output logic  [      3:0] m_axi_arqos_o,
    output logic              m_axi_arvalid_o,
    input  logic              m_axi_arready_i,
    input  logic  [  IdW-1:0] m_axi_rid_i,
    input  logic  [DataW-1:0] m_axi_rdata_i,
    input  logic  [      1:0] m_axi_rresp_i,
    input  logic              m_axi_rlast_i,
    input  logic              m_axi_rvalid_i,
    output logic              m_axi_rready_o
);

  localparam int unsigned CountW = $clog2(NumIds + 1);
  localparam int unsigned TableW = ClientW + DestW;
  localparam int unsigned ArW = IdW + AddrW;

  // normal non-cacheable bufferable, unprivileged secure data access
  localparam logic [3:0] ArCache = 4'b0011;
  localparam logic [2:0] ArProt = 3'b000;
  localparam logic [3:0] ArQos = 4'd0;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [1:0] RespOkay = 2'b00;

  // never-used ids first, then the free list
  logic [CountW-1:0] fresh_q;
  logic fresh_left;
  logic free_pop_valid;
  logic free_pop;
  logic [IdW-1:0] free_pop_id;
  logic free_push;
  logic free_push_ready;
  logic [IdW-1:0] free_push_id;
  logic id_avail;
  logic [IdW-1:0] new_id;

  logic [CountW-1:0] free_count;
  logic [CountW-1:0] in_use_q;
  logic [1:0] ar_count;
  logic unused_count;

  assign unused_count = ^free_count;
  assign fresh_left = fresh_q < CountW'(NumIds);
  assign id_avail = fresh_left || free_pop_valid;
  assign new_id = fresh_left ? IdW'(fresh_q) : free_pop_id;

  abx_fifo #(
      .Width(IdW),
      .Depth(NumIds)
  ) u_free_ids (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(free_push),
      .push_ready_o(free_push_ready),
      .push_data_i (free_push_id),
      .pop_valid_o (free_pop_valid),
      .pop_ready_i (free_pop),
      .pop_data_o  (free_pop_id),
      .count_o     (free_count)
  );

  // req_ready_o comes from flops, because a path from req_valid_i would join
  // two units' port budgets in one cycle. One client is offered ready per
  // cycle, picked from the valid inputs of the cycle before, and only when
  // the address queue stays within two entries with the request that may
  // arrive. The port-1 change bound counts on those two.
  logic [NumClients-1:0] ready_q;
  logic [NumClients-1:0] ready_d;
  logic [ClientW-1:0] grant_q;
  logic [ClientW-1:0] grant_d;
  logic grant_found;
  logic accept;
  logic ar_push_ready;
  logic ar_pop;
  logic room_next;
  logic in_use_below;
  logic in_use_last;
  logic id_next;

  // client inputs padded to a power of two, so that a grant index never reads past them
  localparam int unsigned ClientSlots = 1 << ClientW;
  logic [ClientSlots-1:0] valid_slots;
  addr_t [ClientSlots-1:0] addr_slots;
  logic [ClientSlots-1:0][DestW-1:0] dest_slots;

  always_comb begin
    valid_slots = '0;
    addr_slots  = '0;
    dest_slots  = '0;
    for (int unsigned c = 0; c < NumClients; c++) begin
      valid_slots[c] = req_valid_i[c];
      addr_slots[c]  = req_addr_i[c];
      dest_slots[c]  = req_dest_i[c];
    end
  end

  assign accept   = |(ready_q & req_valid_i);
  assign free_pop = accept && !fresh_left;
  assign ar_pop   = m_axi_arvalid_o && m_axi_arready_i;

  // next grant, round robin after the current one
  always_comb begin
    grant_d = grant_q;
    grant_found = valid_slots[grant_q] && !accept;
    for (int unsigned k = 1; k <= NumClients; k++) begin
      int unsigned index;
      logic [ClientW-1:0] c;
      index = 32'(grant_q) + k;
      c = ClientW'((index >= NumClients) ? index - NumClients : index);
      if (!grant_found && valid_slots[c]) begin
        grant_d = c;
        grant_found = 1'b1;
      end
    end
  end

  // room and a free id in the next cycle
  assign room_next = ar_count == 2'd0 || ar_pop || (ar_count == 2'd1 && !accept);
  assign in_use_below = in_use_q < CountW'(NumIds - 1);
  assign in_use_last = in_use_q == CountW'(NumIds - 1);
  assign id_next = in_use_below || (in_use_last && !accept) || free_push;

  always_comb begin
    ready_d = '0;
    ready_d[grant_d] = room_next && id_next;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= '0;
      grant_q <= '0;
      fresh_q <= '0;
    end else begin
      ready_q <= ready_d;
      grant_q <= grant_d;
      if (accept && fresh_left) begin
        fresh_q <= fresh_q + 1'b1;
      end
    end
  end

  assign req_ready_o = ready_q;

  // address channel queue
  logic [ArW-1:0] ar_push_data;
  logic [ArW-1:0] ar_pop_data;

  assign ar_push_data = {new_id, addr_slots[grant_q]};

  abx_fifo #(
      .Width(ArW),
      .Depth(2)
  ) u_ar_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(accept),
      .push_ready_o(ar_push_ready),
      .push_data_i (ar_push_data),
      .pop_valid_o (m_axi_arvalid_o),
      .pop_ready_i (m_axi_arready_i),
      .pop_data_o  (ar_pop_data),
      .count_o     (ar_count)
  );

  assign m_axi_arid_o    = ar_pop_data[ArW-1-:IdW];
  assign m_axi_araddr_o  = ar_pop_data[AddrW-1:0];
  assign m_axi_arlen_o   = 8'(BeatsPerReq - 1);
  assign m_axi_arsize_o  = 3'($clog2(DataW / 8));
  assign m_axi_arburst_o = BurstIncr;
  assign m_axi_arlock_o  = 1'b0;
  assign m_axi_arcache_o = ArCache;
  assign m_axi_arprot_o  = ArProt;
  assign m_axi_arqos_o   = ArQos;

  // id table, written at accept and read as the beat arrives
  logic [TableW-1:0] table_rd_data;

  abx_ram_1r1w #(
      .Depth(NumIds),
      .Width(TableW)
  ) u_id_table (
      .clk_i    (clk_i),
      .wr_en_i  (accept),
      .wr_addr_i(new_id),
      .wr_data_i({grant_q, dest_slots[grant_q]}),
      .rd_en_i  (m_axi_rvalid_i),
      .rd_addr_i(m_axi_rid_i),
      .rd_data_o(table_rd_data)
  );

  // read data stage
  logic rready_q;
  logic beat_q;
  logic [IdW-1:0] rid_q;
  logic [DataW-1:0] rdata_q;
  logic rerr_q;
  logic rlast_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q   <= 1'b0;
      rready_q <= 1'b0;
    end else begin
      beat_q   <= m_axi_rvalid_i && rready_q;
      rready_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (m_axi_rvalid_i) begin
      rid_q   <= m_axi_rid_i;
      rdata_q <= m_axi_rdata_i;
      rerr_q  <= m_axi_rresp_i != RespOkay;
      rlast_q <= m_axi_rlast_i;
    end
  end

  assign m_axi_rready_o = rready_q;

  // beat index and first error, kept per id because bursts may interleave
  logic sticky_err;
  logic [BeatW-1:0] beat_index;

  if (BeatsPerReq > 1) begin : g_multi_beat
    logic [NumIds-1:0] err_seen_q;
    logic [NumIds-1:0][BeatW-1:0] beat_count_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        err_seen_q   <= '0;
        beat_count_q <= '0;
      end else if (beat_q) begin
        err_seen_q[rid_q]   <= !rlast_q && (err_seen_q[rid_q] || rerr_q);
        beat_count_q[rid_q] <= rlast_q ? '0 : beat_count_q[rid_q] + 1'b1;
      end
    end

    assign sticky_err = err_seen_q[rid_q];
    assign beat_index = beat_count_q[rid_q];
  end else begin : g_single_beat
    assign sticky_err = 1'b0;
    assign beat_index = '0;
  end

  assign rsp_valid_o  = beat_q;
  assign rsp_client_o = table_rd_data[TableW-1-:ClientW];
  assign rsp_dest_o   = table_rd_data[DestW-1:0];
  assign rsp_beat_o   = beat_index;
  assign rsp_data_o   = rdata_q;
  assign rsp_err_o    = rerr_q || sticky_err;
  assign beat_o       = beat_q;

  // release on the last beat
  assign free_push    = beat_q && rlast_q;
  assign free_push_id = rid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_use_q <= '0;
    end else if (accept != free_push) begin
      in_use_q <= accept ? in_use_q + 1'b1 : in_use_q - 1'b1;
    end
  end

  assign idle_o = in_use_q == '0;

  `ABX_ASSERT_IMPLIES(IdForEveryTake, accept, id_avail)
  `ABX_ASSERT_IMPLIES(RoomForEveryTake, accept, ar_push_ready)
  `ABX_ASSERT_NEVER(TwoClientsReady, !$onehot0(req_ready_o))
  `ABX_ASSERT_NEVER(GrantBeyondClients, 32'(grant_q) >= NumClients)
  `ABX_ASSERT_NEVER(FreeListOverflow, free_push && !free_push_ready)
  `ABX_ASSERT_NEVER(TooManyInUse, in_use_q > CountW'(NumIds))
  `ABX_ASSERT_NEVER(ReleaseWhenIdle, free_push && in_use_q == '0)
  `ABX_ASSERT_HANDSHAKE(ArStable, m_axi_arvalid_o, m_axi_arready_i, {m_axi_arid_o, m_axi_araddr_o})
  `ABX_ASSERT_NEVER(RreadyFell, $fell(m_axi_rready_o))
  `ABX_ASSERT_IMPLIES(RreadyWhenBeat, m_axi_rvalid_i, m_axi_rready_o)
  `ABX_ASSERT_IMPLIES(RreadyWhileBusy, !idle_o, m_axi_rready_o)
  `ABX_ASSERT_KNOWN(RvalidKnown, m_axi_rvalid_i)
  `ABX_ASSERT_IMPLIES(RidKnown, m_axi_rvalid_i, !$isunknown(m_axi_rid_i))
  `ABX_ASSERT(AnswerEveryBeat, rsp_valid_o == $past(m_axi_rvalid_i && m_axi_rready_o))

  for (genvar c = 0; c < NumClients; c++) begin : g_client_checks
    `ABX_ASSERT_HANDSHAKE(RequestStable, req_valid_i[c], req_ready_o[c], {
                          req_addr_i[c], req_dest_i[c]})
  end

`ifndef SYNTHESIS
  // ids on the bus, for the checks only
  logic [NumIds-1:0] issued_q;
  logic ar_fire;
  logic [IdW-1:0] ar_id;

  assign ar_fire = m_axi_arvalid_o && m_axi_arready_i;
  assign ar_id   = m_axi_arid_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= '0;
    end else begin
      if (free_push) begin
        issued_q[rid_q] <= 1'b0;
      end
      if (ar_fire) begin
        issued_q[ar_id] <= 1'b1;
      end
    end
  end

  `ABX_ASSERT_NEVER(IdIssuedTwice, ar_fire && issued_q[ar_id])
  `ABX_ASSERT_IMPLIES(IdInRange, ar_fire, 32'(ar_id) < NumIds)
  `ABX_ASSERT_IMPLIES(ReturnWasOutstanding, m_axi_rvalid_i,
                      32'(m_axi_rid_i) < NumIds && issued_q[m_axi_rid_i])
`endif

`ifndef SYNTHESIS
  // reserved destinations, for the checks only
  logic [NumIds-1:0] reserved_q;
  logic [NumIds-1:0][TableW-1:0] reserved_dest_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q <= '0;
    end else begin
      if (ar_fire) begin
        reserved_q[ar_id] <= 1'b0;
      end
      if (accept) begin
        reserved_q[new_id] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      reserved_dest_q[new_id] <= {grant_q, req_dest_i[grant_q]};
    end
  end

  `ABX_ASSERT_IMPLIES(TakeFreeId, accept,
                      32'(new_id) < NumIds && !reserved_q[new_id] && !issued_q[new_id])
  `ABX_ASSERT_IMPLIES(IssueReserved, ar_fire, reserved_q[ar_id])
  `ABX_ASSERT_IMPLIES(AnswerToReserved, rsp_valid_o,
                      issued_q[rid_q] && {rsp_client_o, rsp_dest_o} == reserved_dest_q[rid_q])
  `ABX_ASSERT_IMPLIES(IdleNoneIssued, idle_o, issued_q == '0 && reserved_q == '0)
`endif

endmodule
