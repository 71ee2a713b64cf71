`include "abx_assert.svh"

module abx_index_streamer
  import abx_pkg::*;
  import abx_index_streamer_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input job_ctx_t [NumJobs-1:0] job_ctx_i,
    input logic     [NumJobs-1:0] job_abort_i,

    input  logic         so_valid_i,
    output logic         so_ready_o,
    input  stream_open_t so_i,

    input  logic       item_valid_i,
    output logic       item_ready_o,
    input  slot_item_t item_i,

    output logic      ix_req_valid_o,
    input  logic      ix_req_ready_i,
    output desc_req_t ix_req_o,
    input  logic      ix_rsp_valid_i,
    output logic      wt_req_valid_o,
    input  logic      wt_req_ready_i,
    output desc_req_t wt_req_o,
    input  logic      wt_rsp_valid_i,
    input  desc_rsp_t rsp_i,

    output logic       edge_valid_o,
    input  logic       edge_ready_i,
    output edge_beat_t edge_o,

    output events_t events_o
);

  logic [PosW-1:0] distance;

  // the abort is registered because it fans out to every line of both windows.
  // a tag keeps its abort until it is freed, so the delay changes no outcome.
  logic [NumJobs-1:0] job_abort_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_abort_q <= '0;
    end else begin
      job_abort_q <= job_abort_i;
    end
  end

  // stream records, in job order
  logic [Recs-1:0] rec_valid_q;
  logic [Recs-1:0][Streams-1:0] rec_busy_q;
  job_tag_t [Recs-1:0] rec_tag_q;
  edge_idx_t [Recs-1:0] rec_edge_first_q;
  logic [Recs-1:0][Streams-1:0][3:0] rec_word_q;
  logic [Recs-1:0] rec_weighted_q;
  logic [Recs-1:0][2:0] rec_cut_q;
  logic [Recs-1:0] rec_lap_q;
  logic [RecW-1:0] rec_wr_ptr_q;
  logic rec_wr_lap_q;
  logic [Streams-1:0][Recs-1:0] rec_pop;

  logic so_fire;
  addr_t so_col_base;
  addr_t so_weight_base;
  logic so_weighted;

  assign so_ready_o = !rec_valid_q[rec_wr_ptr_q];
  assign so_fire = so_valid_i && so_ready_o;
  assign so_col_base = job_ctx_i[so_i.tag].col_base;
  assign so_weight_base = job_ctx_i[so_i.tag].weight_base;
  assign so_weighted = job_ctx_i[so_i.tag].op == OP_WSUM;

  // first beat edge count
  logic [Streams-1:0][3:0] so_word;
  logic [Streams-1:0][4:0] so_room;
  logic [2:0] so_cut;

  assign so_word[StreamIndex]  = so_col_base[5:2] + so_i.edge_first[3:0];
  assign so_word[StreamWeight] = so_weight_base[5:2] + so_i.edge_first[3:0];

  always_comb begin
    for (int s = 0; s < Streams; s++) begin
      so_room[s] = 5'(WordsPerLine) - 5'(so_word[s]);
    end
    so_cut = 3'(EdgesPerBeat);
    if (so_room[StreamIndex] < 5'(so_cut)) begin
      so_cut = 3'(so_room[StreamIndex]);
    end
    if (so_weighted && so_room[StreamWeight] < 5'(so_cut)) begin
      so_cut = 3'(so_room[StreamWeight]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_valid_q <= '0;
      rec_busy_q <= '0;
      rec_tag_q <= '0;
      rec_edge_first_q <= '0;
      rec_word_q <= '0;
      rec_weighted_q <= '0;
      rec_cut_q <= '0;
      rec_lap_q <= '0;
      rec_wr_ptr_q <= '0;
      rec_wr_lap_q <= 1'b0;
    end else begin
      for (int r = 0; r < Recs; r++) begin
        for (int s = 0; s < Streams; s++) begin
          if (rec_pop[s][r]) begin
            rec_busy_q[r][s] <= 1'b0;
          end
        end
        if (rec_valid_q[r] && rec_busy_q[r] == '0) begin
          rec_valid_q[r] <= 1'b0;
        end
      end
      if (so_fire) begin
        rec_valid_q[rec_wr_ptr_q] <= 1'b1;
        rec_busy_q[rec_wr_ptr_q] <= '1;
        rec_tag_q[rec_wr_ptr_q] <= so_i.tag;
        rec_edge_first_q[rec_wr_ptr_q] <= so_i.edge_first;
        rec_word_q[rec_wr_ptr_q] <= so_word;
        rec_weighted_q[rec_wr_ptr_q] <= so_weighted;
        rec_cut_q[rec_wr_ptr_q] <= so_cut;
        rec_lap_q[rec_wr_ptr_q] <= rec_wr_lap_q;
        {rec_wr_lap_q, rec_wr_ptr_q} <= {rec_wr_lap_q, rec_wr_ptr_q} + (RecW + 1)'(1);
      end
    end
  end

  // beat generator
  logic  beat_valid;
  logic  beat_ready;
  beat_t beat;

  abx_index_streamer_beat u_beat (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .rec_valid_i     (rec_valid_q),
      .rec_lap_i       (rec_lap_q),
      .rec_cut_i       (rec_cut_q),
      .rec_weighted_i  (rec_weighted_q),
      .rec_tag_i       (rec_tag_q),
      .rec_edge_first_i(rec_edge_first_q),
      .item_valid_i    (item_valid_i),
      .item_ready_o    (item_ready_o),
      .item_i          (item_i),
      .beat_valid_o    (beat_valid),
      .beat_ready_i    (beat_ready),
      .beat_o          (beat)
  );

  // word offsets and lines touched
  logic lines_valid;
  logic lines_ready;
  beat_t lines_beat;
  lines_t [Streams-1:0] lines;

  abx_index_streamer_lines u_lines (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .rec_edge_first_i(rec_edge_first_q),
      .rec_word_i      (rec_word_q),
      .distance_i      (distance),
      .beat_valid_i    (beat_valid),
      .beat_ready_o    (beat_ready),
      .beat_i          (beat),
      .lines_valid_o   (lines_valid),
      .lines_ready_i   (lines_ready),
      .lines_beat_o    (lines_beat),
      .lines_o         (lines)
  );

  // demand lookup and read
  logic [Streams-1:0] need;
  logic [RecW-1:0] dm_rec;
  lines_t [Streams-1:0] dm_lines;
  logic classify;
  logic [Streams-1:0] unit_ready;
  logic [Streams-1:0] unit_arrived;
  logic [Streams-1:0] unit_err_first;
  logic [Streams-1:0] unit_err_second;
  logic dm_read;
  logic dm_close;
  logic [Streams-1:0] dm_advance;
  logic [Streams-1:0] unit_settled;
  logic [Streams-1:0][LineW-1:0] rd_data;
  logic busy;
  logic [2:0] edges;
  logic index_stall;

  abx_index_streamer_lookup u_lookup (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .job_abort_i    (job_abort_q),
      .lines_valid_i  (lines_valid),
      .lines_ready_o  (lines_ready),
      .lines_beat_i   (lines_beat),
      .lines_i        (lines),
      .dm_valid_o     (need),
      .dm_rec_o       (dm_rec),
      .dm_lines_o     (dm_lines),
      .dm_classify_o  (classify),
      .dm_ready_i     (unit_ready),
      .dm_arrived_i   (unit_arrived),
      .dm_err_first_i (unit_err_first),
      .dm_err_second_i(unit_err_second),
      .dm_read_o      (dm_read),
      .dm_close_o     (dm_close),
      .dm_advance_o   (dm_advance),
      .dm_settled_i   (unit_settled),
      .rd_data_i      (rd_data),
      .busy_o         (busy),
      .edges_o        (edges),
      .index_stall_o  (index_stall),
      .edge_valid_o   (edge_valid_o),
      .edge_ready_i   (edge_ready_i),
      .edge_o         (edge_o)
  );

  // stream units
  logic [Streams-1:0] req_valid;
  logic [Streams-1:0] req_ready;
  desc_req_t [Streams-1:0] req;
  logic [Streams-1:0] rsp_valid;
  logic [Streams-1:0] probe_alloc;
  logic [Streams-1:0][PosW-1:0] probe_alloc_pos;
  logic [Streams-1:0] probe_arrive;
  logic [Streams-1:0][PosW-1:0] probe_arrive_pos;
  logic [Streams-1:0] ev_n;
  logic [Streams-1:0] ev_p;
  logic [Streams-1:0] ev_a;
  logic [Streams-1:0] ev_alpha;
  logic [Streams-1:0] ev_b;
  logic [Streams-1:0] ev_beta;
  logic [Streams-1:0] ev_d;
  logic [Streams-1:0] ev_delta;
  logic [Streams-1:0] ev_md;
  logic [Streams-1:0] ev_mf;
  logic [Streams-1:0] ev_mp;
  logic [Streams-1:0] ev_m;

  assign rsp_valid[StreamIndex] = ix_rsp_valid_i;
  assign rsp_valid[StreamWeight] = wt_rsp_valid_i;
  assign ix_req_valid_o = req_valid[StreamIndex];
  assign ix_req_o = req[StreamIndex];
  assign req_ready[StreamIndex] = ix_req_ready_i;
  assign wt_req_valid_o = req_valid[StreamWeight];
  assign wt_req_o = req[StreamWeight];
  assign req_ready[StreamWeight] = wt_req_ready_i;

  for (genvar s = 0; s < Streams; s++) begin : g_stream
    abx_index_streamer_stream #(
        .Recs(Recs)
    ) u_stream (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .open_valid_i     (so_fire),
        .open_rec_i       (rec_wr_ptr_q),
        .open_tag_i       (so_i.tag),
        .open_used_i      (s == StreamIndex || so_weighted),
        .open_base_i      ((s == StreamIndex) ? so_col_base : so_weight_base),
        .open_edge_first_i(so_i.edge_first),
        .open_edge_end_i  (so_i.edge_end),
        .rec_pop_o        (rec_pop[s]),
        .job_abort_i      (job_abort_q),
        .distance_i       (distance),
        .ld_valid_i       (lines_valid && lines_ready),
        .ld_rec_i         (lines_beat.rec),
        .ld_first_line_i  (lines[s].first_line),
        .ld_last_line_i   (lines[s].last_line),
        .ld_target_i      (lines[s].target),
        .dm_valid_i       (need[s]),
        .dm_rec_i         (dm_rec),
        .dm_first_line_i  (dm_lines[s].first_line),
        .dm_last_line_i   (dm_lines[s].last_line),
        .dm_cross_i       (dm_lines[s].straddle),
        .dm_enter_i       (dm_lines[s].enter),
        .dm_target_i      (dm_lines[s].target),
        .dm_classify_i    (classify),
        .dm_ready_o       (unit_ready[s]),
        .dm_arrived_o     (unit_arrived[s]),
        .dm_err_first_o   (unit_err_first[s]),
        .dm_err_second_o  (unit_err_second[s]),
        .dm_read_i        (dm_read),
        .dm_half_i        (dm_lines[s].word[3]),
        .dm_close_i       (dm_close),
        .dm_advance_i     (dm_advance[s]),
        .dm_settled_o     (unit_settled[s]),
        .rd_data_o        (rd_data[s]),
        .req_valid_o      (req_valid[s]),
        .req_ready_i      (req_ready[s]),
        .req_o            (req[s]),
        .rsp_valid_i      (rsp_valid[s]),
        .rsp_i            (rsp_i),
        .alloc_o          (probe_alloc[s]),
        .alloc_pos_o      (probe_alloc_pos[s]),
        .arrive_o         (probe_arrive[s]),
        .arrive_pos_o     (probe_arrive_pos[s]),
        .ev_n_o           (ev_n[s]),
        .ev_p_o           (ev_p[s]),
        .ev_a_o           (ev_a[s]),
        .ev_alpha_o       (ev_alpha[s]),
        .ev_b_o           (ev_b[s]),
        .ev_beta_o        (ev_beta[s]),
        .ev_d_o           (ev_d[s]),
        .ev_delta_o       (ev_delta[s]),
        .ev_md_o          (ev_md[s]),
        .ev_mf_o          (ev_mf[s]),
        .ev_mp_o          (ev_mp[s]),
        .ev_m_o           (ev_m[s])
    );
  end

  // run-ahead distance
  abx_index_streamer_distance u_distance (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .alloc_i     (probe_alloc[StreamIndex]),
      .alloc_pos_i (probe_alloc_pos[StreamIndex]),
      .arrive_i    (probe_arrive[StreamIndex]),
      .arrive_pos_i(probe_arrive_pos[StreamIndex]),
      .busy_i      (busy),
      .edges_i     (edges),
      .distance_o  (distance)
  );

  // registered events of both streams
  events_t events;
  events_t events_q;

  always_comb begin
    events = '0;
    events.pf_n = 2'(ev_n[0]) + 2'(ev_n[1]);
    events.pf_p = 2'(ev_p[0]) + 2'(ev_p[1]);
    events.pf_a = 2'(ev_a[0]) + 2'(ev_a[1]);
    events.pf_alpha = 2'(ev_alpha[0]) + 2'(ev_alpha[1]);
    events.pf_b = 2'(ev_b[0]) + 2'(ev_b[1]);
    events.pf_beta = 2'(ev_beta[0]) + 2'(ev_beta[1]);
    events.pf_d = 2'(ev_d[0]) + 2'(ev_d[1]);
    events.pf_delta = 2'(ev_delta[0]) + 2'(ev_delta[1]);
    events.pf_md = 2'(ev_md[0]) + 2'(ev_md[1]);
    events.pf_mf = 2'(ev_mf[0]) + 2'(ev_mf[1]);
    events.pf_mp = 2'(ev_mp[0]) + 2'(ev_mp[1]);
    events.pf_m = 2'(ev_m[0]) + 2'(ev_m[1]);
    events.index_stall = index_stall;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_q <= '0;
    end else begin
      events_q <= events;
    end
  end

  assign events_o = events_q;

  // checks
  `ABX_ASSERT_HANDSHAKE(SoStable, so_valid_i, so_ready_o, so_i)
  `ABX_ASSERT_KNOWN(SoReadyKnown, so_ready_o)
  `ABX_ASSERT_KNOWN(IxReqValidKnown, ix_req_valid_o)
  `ABX_ASSERT_KNOWN(WtReqValidKnown, wt_req_valid_o)

endmodule
