module qh_wstore
  import qh_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
          qh_wread_if.provider    wread,
          qh_slotmap_if.monitor   slotmap,
          qh_wproj_if.wstore      wproj,
          qh_revert_if.wstore     revert,
          qh_wload_if.wstore      wload,
          qh_hostrd_if.mem        hostrd,
          qh_wstore_csr_if.wstore csr
);

  localparam int unsigned ProjectedRows = 2 * NumSlots * BeatsPerChannel;
  localparam int unsigned ProjectedAddrWidth = $clog2(ProjectedRows);
  localparam int unsigned RowParts = 2;
  localparam int unsigned PartWeights = WeightsPerRow / RowParts;

  // request and stage 1
  logic boundary;
  logic s1_valid;
  channel_t s1_channel;
  beat_t s1_beat;
  slot_t s1_slot;
  logic s1_projected;
  logic s1_bank;
  logic s1_read_shift;
  logic s2_valid;
  beat_t s2_beat;
  logic s2_projected;
  logic s2_row_staged;
  weight_row_t row;

  // bank state
  logic [NumSlots-1:0] use_projected;
  logic [NumSlots-1:0] active_bank;
  logic [NumSlots-1:0] revert_pending;
  logic commit_pending;
  slot_t commit_pending_slot;
  logic commit_done;
  logic commit_applied;
  logic commit_discarded;
  shift_word_t bank_shift_word;
  shift_word_t host_bank_shift;
  logic [5:0] host_bank_shift_index;

  // staging and groups
  logic inside_group_channel;
  logic start_block;
  logic [BeatsPerChannel-1:0] row_take;
  logic shift_take;
  logic group_pending;
  logic group_active;
  logic group_start;
  logic group_complete;
  channel_t group_channel;
  logic [BeatsPerChannel-1:0] row_written;
  logic shift_written;
  weight_row_t [BeatsPerChannel-1:0] stage_rows;
  shift_word_t stage_shift;
  logic [NumChannels-1:0] loaded;
  logic group_done;

  // host window
  logic host_want_quiescent;
  beat_t host_quiescent_beat;
  channel_t host_quiescent_channel;
  logic host_want_projected;
  logic [ProjectedAddrWidth-1:0] host_projected_row;
  logic host_want_shift;
  channel_t host_shift_channel;
  logic host_grant;

  // ram data
  weight_row_t [BeatsPerChannel-1:0] quiescent_rdata;
  weight_row_t projected_rdata;
  shift_word_t shift_rdata;

  // row parts
  weight_t [RowParts-1:0][BeatsPerChannel-1:0][PartWeights-1:0] quiescent_part;
  weight_t [RowParts-1:0][BeatsPerChannel-1:0][PartWeights-1:0] stage_part;

  qh_wstore_bank u_bank (
      .clk                (clk),
      .rst_n              (rst_n),
      .req                (wread.req),
      .sos                (wread.sos),
      .slot_hit           (wread.slot_hit),
      .slot               (wread.slot),
      .boundary           (boundary),
      .s1_projected       (s1_projected),
      .s1_bank            (s1_bank),
      .mapped             (slotmap.mapped),
      .gen                (slotmap.gen),
      .remap              (slotmap.remap),
      .commit_req         (wproj.commit_req),
      .commit_slot        (wproj.commit_slot),
      .commit_gen         (wproj.commit_gen),
      .commit_quiescent   (wproj.commit_quiescent),
      .solve_remapped     (revert.solve_remapped),
      .commit_pending     (commit_pending),
      .commit_pending_slot(commit_pending_slot),
      .commit_done        (commit_done),
      .commit_applied     (commit_applied),
      .commit_discarded   (commit_discarded),
      .revert             (revert.revert),
      .revert_pending     (revert_pending),
      .use_projected      (use_projected),
      .active_bank        (active_bank),
      .bshift_wr          (wproj.bshift_wr),
      .bshift_slot        (wproj.bshift_slot),
      .bshift_data        (wproj.bshift_data),
      .read_shift_slot    (s1_slot),
      .read_shift         (bank_shift_word),
      .host_shift_index   (host_bank_shift_index),
      .host_shift         (host_bank_shift)
  );

  assign revert.use_projected = use_projected;
  assign revert.active_bank   = active_bank;

  qh_wstore_stage u_stage (
      .clk              (clk),
      .rst_n            (rst_n),
      .st_wr            (wload.st_wr),
      .st_index         (wload.st_index),
      .st_data          (wload.st_data),
      .group_req        (wload.group_req),
      .group_req_channel(wload.group_channel),
      .busy             (wload.busy),
      .start_block      (start_block),
      .row_take         (row_take),
      .shift_take       (shift_take),
      .group_pending    (group_pending),
      .group_active     (group_active),
      .group_start      (group_start),
      .group_complete   (group_complete),
      .group_channel    (group_channel),
      .row_written      (row_written),
      .shift_written    (shift_written),
      .stage_rows       (stage_rows),
      .stage_shift      (stage_shift),
      .loaded           (loaded),
      .group_done       (group_done)
  );

  // wread, wproj and csr each go whole to one sub-module, because synthesis ties
  // low a modport output that a sub-module leaves undriven
  qh_wstore_read u_read (
      .clk                 (clk),
      .rst_n               (rst_n),
      .wread               (wread),
      .s1_valid            (s1_valid),
      .s1_channel          (s1_channel),
      .s1_beat             (s1_beat),
      .s1_slot             (s1_slot),
      .s1_projected        (s1_projected),
      .s1_read_shift       (s1_read_shift),
      .group_active        (group_active),
      .group_start         (group_start),
      .group_channel       (group_channel),
      .row_written         (row_written),
      .shift_written       (shift_written),
      .stage_shift         (stage_shift),
      .loaded              (loaded),
      .inside_group_channel(inside_group_channel),
      .bank_shift_word     (bank_shift_word),
      .shift_rdata         (shift_rdata),
      .s2_valid            (s2_valid),
      .s2_beat             (s2_beat),
      .s2_projected        (s2_projected),
      .s2_row_staged       (s2_row_staged),
      .row                 (row)
  );

  for (genvar part = 0; part < RowParts; part++) begin : g_row
    for (genvar beat = 0; beat < BeatsPerChannel; beat++) begin : g_beat
      assign quiescent_part[part][beat] = quiescent_rdata[beat][part*PartWeights+:PartWeights];
      assign stage_part[part][beat] = stage_rows[beat][part*PartWeights+:PartWeights];
    end

    qh_wstore_row #(
        .Weights(PartWeights)
    ) u_row (
        .clk            (clk),
        .s2_valid       (s2_valid),
        .s2_beat        (s2_beat),
        .s2_projected   (s2_projected),
        .s2_row_staged  (s2_row_staged),
        .quiescent_rdata(quiescent_part[part]),
        .projected_rdata(projected_rdata[part*PartWeights+:PartWeights]),
        .stage_rows     (stage_part[part]),
        .row            (row[part*PartWeights+:PartWeights])
    );
  end

  qh_wstore_ram u_ram (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .wproj                 (wproj),
      .csr                   (csr),
      .s1_valid              (s1_valid),
      .s1_channel            (s1_channel),
      .s1_beat               (s1_beat),
      .s1_slot               (s1_slot),
      .s1_projected          (s1_projected),
      .s1_bank               (s1_bank),
      .s1_read_shift         (s1_read_shift),
      .group_active          (group_active),
      .inside_group_channel  (inside_group_channel),
      .group_channel         (group_channel),
      .row_written           (row_written),
      .shift_written         (shift_written),
      .stage_rows            (stage_rows),
      .stage_shift           (stage_shift),
      .loaded                (loaded),
      .start_block           (start_block),
      .row_take              (row_take),
      .shift_take            (shift_take),
      .host_want_quiescent   (host_want_quiescent),
      .host_quiescent_beat   (host_quiescent_beat),
      .host_quiescent_channel(host_quiescent_channel),
      .host_want_projected   (host_want_projected),
      .host_projected_row    (host_projected_row),
      .host_want_shift       (host_want_shift),
      .host_shift_channel    (host_shift_channel),
      .host_grant            (host_grant),
      .quiescent_rdata       (quiescent_rdata),
      .projected_rdata       (projected_rdata),
      .shift_rdata           (shift_rdata),
      .active_bank           (active_bank),
      .commit_done           (commit_done),
      .commit_applied        (commit_applied),
      .commit_discarded      (commit_discarded),
      .group_done            (group_done)
  );

  qh_wstore_host u_host (
      .clk              (clk),
      .rst_n            (rst_n),
      .req              (hostrd.req),
      .addr             (WstoreHostAddrWidth'(hostrd.addr)),
      .rvalid           (hostrd.rvalid),
      .rdata            (hostrd.rdata),
      .want_quiescent   (host_want_quiescent),
      .quiescent_beat   (host_quiescent_beat),
      .quiescent_channel(host_quiescent_channel),
      .want_projected   (host_want_projected),
      .projected_row    (host_projected_row),
      .want_shift       (host_want_shift),
      .shift_channel    (host_shift_channel),
      .grant            (host_grant),
      .bank_shift_index (host_bank_shift_index),
      .quiescent_rdata  (quiescent_rdata),
      .projected_rdata  (projected_rdata),
      .shift_rdata      (shift_rdata),
      .bank_shift_rdata (host_bank_shift)
  );

endmodule
