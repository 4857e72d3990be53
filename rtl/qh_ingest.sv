module qh_ingest
  import qh_pkg::*;
#(
    parameter int unsigned Channels = NumChannels
) (
    input logic clk,
    input logic rst_n,

    // sample input
    input  logic                       s_axis_tvalid,
    output logic                       s_axis_tready,
    input  logic [AxisInDataWidth-1:0] s_axis_tdata,
    input  logic [AxisInUserWidth-1:0] s_axis_tuser,

    qh_beat_if.source       beat,
    qh_slotmap_if.source    slotmap,
    qh_mark_if.ingest       mark,
    qh_snap_if.ingest       snap,
    qh_blank_if.ingest      blank,
    qh_ingest_csr_if.ingest csr
);

  logic in_valid;
  logic in_sos;
  channel_t in_channel;

  logic boundary;
  logic present;
  logic last;
  logic discard;
  channel_t expect_channel;

  logic beat_valid;
  beat_data_t beat_data;
  channel_t beat_channel;
  beat_t beat_index;
  logic beat_sos;
  logic beat_abort;
  logic [InputsPerBeat-1:0] beat_clip;
  logic slot_hit;
  slot_t slot;

  logic frame_err;
  frame_err_e frame_err_kind;
  logic [NumSlots-1:0] remap;
  gen_t [NumSlots-1:0] gen;
  logic tbl_reject;
  logic handover;
  logic overrun;
  logic capture;

  // input
  assign s_axis_tready = rst_n;
  assign in_valid = s_axis_tvalid && rst_n;
  assign in_sos = s_axis_tuser[ChannelWidth];
  assign in_channel = s_axis_tuser[ChannelWidth-1:0];

  qh_ingest_frame u_frame (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (in_valid),
      .in_data       (beat_data_t'(s_axis_tdata)),
      .in_sos        (in_sos),
      .in_channel    (in_channel),
      .boundary      (boundary),
      .present       (present),
      .last          (last),
      .discard       (discard),
      .expect_channel(expect_channel),
      .beat_valid    (beat_valid),
      .beat_data     (beat_data),
      .beat_channel  (beat_channel),
      .beat_index    (beat_index),
      .beat_sos      (beat_sos),
      .beat_abort    (beat_abort),
      .beat_clip     (beat_clip),
      .frame_err     (frame_err),
      .frame_err_kind(frame_err_kind)
  );

  // slot table
  qh_ingest_table #(
      .Channels(Channels)
  ) u_table (
      .clk           (clk),
      .rst_n         (rst_n),
      .wr            (csr.tbl_wr),
      .wr_channel    (csr.tbl_wr_channel),
      .wr_map        (csr.tbl_wr_map),
      .wr_slot       (csr.tbl_wr_slot),
      .commit        (csr.tbl_commit),
      .reject        (tbl_reject),
      .pending       (csr.tbl_pending),
      .rd_channel    (csr.tbl_rd_channel),
      .rd_shadow     (csr.tbl_rd_shadow),
      .rd_map        (csr.tbl_rd_map),
      .rd_slot       (csr.tbl_rd_slot),
      .boundary      (boundary),
      .lookup_channel(expect_channel),
      .lookup_hit    (slot_hit),
      .lookup_slot   (slot),
      .mapped        (slotmap.mapped),
      .channel       (slotmap.channel),
      .gen           (gen),
      .remap         (remap)
  );

  // clip counters
  qh_ingest_clip u_clip (
      .clk          (clk),
      .rst_n        (rst_n),
      .beat_valid   (beat_valid),
      .beat_index   (beat_index),
      .beat_clip    (beat_clip),
      .rd_index     (csr.clip_rd_index),
      .rd_count     (csr.clip_rd_count),
      .clear        (csr.clip_clear),
      .clear_index  (csr.clip_clear_index),
      .stats_capture(csr.stats_capture),
      .stats_pair   (csr.stats_clip_pair),
      .stats_data   (csr.stats_clip_data)
  );

  // snapshot capture
  qh_ingest_capture u_capture (
      .clk             (clk),
      .rst_n           (rst_n),
      .boundary        (boundary),
      .present         (present),
      .last            (last),
      .discard         (discard),
      .beat_data       (beat_data),
      .beat_index      (beat_index),
      .beat_clip       (beat_clip),
      .slot_hit        (slot_hit),
      .slot            (slot),
      .mark_start      (mark.start),
      .mark_close      (mark.close),
      .mark_start_new  (mark.start_new),
      .mark_close_new  (mark.close_new),
      .gen             (gen),
      .busy            (snap.busy),
      .handover        (handover),
      .half            (snap.half),
      .tags            (snap.tags),
      .carried_start   (mark.carried_start),
      .carried_close   (mark.carried_close),
      .overrun         (overrun),
      .capture         (capture),
      .capture_half    (blank.capture_half),
      .decision        (blank.decision),
      .decision_half   (blank.decision_half),
      .decision_slot   (blank.decision_slot),
      .decision_blanked(blank.decision_blanked),
      .rd_en           (snap.rd_en),
      .rd_slot         (snap.rd_slot),
      .rd_beat         (snap.rd_beat),
      .rd_data         (snap.rd_data)
  );

  // outputs
  // Pulses and valids are gated with rst_n so that they are low from the
  // first cycle of reset, before the flops have seen a clock edge.
  assign beat.valid = beat_valid && rst_n;
  assign beat.data = beat_data;
  assign beat.channel = beat_channel;
  assign beat.beat = beat_index;
  assign beat.sos = beat_sos;
  assign beat.slot_hit = slot_hit;
  assign beat.slot = slot;
  assign beat.abort = beat_abort && rst_n;

  assign slotmap.gen = gen;
  assign slotmap.remap = rst_n ? remap : '0;

  assign mark.boundary = beat_valid && beat_sos && rst_n;
  assign mark.handover = handover && rst_n;
  assign snap.handover = handover && rst_n;
  assign blank.capture = capture && rst_n;

  assign csr.tbl_reject = tbl_reject && rst_n;
  assign csr.boundary = beat_valid && beat_sos && rst_n;
  assign csr.frame_err = frame_err && rst_n;
  assign csr.frame_err_kind = frame_err_kind;
  assign csr.acm_overrun = overrun && rst_n;

endmodule
