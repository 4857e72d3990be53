interface qh_ingest_csr_if;
  import qh_pkg::*;

  // shadow table writes
  logic tbl_wr;
  channel_t tbl_wr_channel;
  logic tbl_wr_map;
  slot_t tbl_wr_slot;
  logic tbl_reject;

  // shadow becomes active at the next boundary
  logic tbl_commit;
  logic tbl_pending;

  // table read, active or shadow copy
  channel_t tbl_rd_channel;
  logic tbl_rd_shadow;
  logic tbl_rd_map;
  slot_t tbl_rd_slot;

  // clip counters
  logic [SlotWidth-1:0] clip_rd_index;
  logic [CountWidth-1:0] clip_rd_count;
  logic clip_clear;
  logic [SlotWidth-1:0] clip_clear_index;

  // clip counters as captured for a statistics record, two a read
  logic stats_capture;
  logic [3:0] stats_clip_pair;
  logic [2*CountWidth-1:0] stats_clip_data;

  // events
  logic boundary;
  logic frame_err;
  frame_err_e frame_err_kind;
  logic acm_overrun;

  modport regs(
      output tbl_wr, tbl_wr_channel, tbl_wr_map, tbl_wr_slot, tbl_commit, tbl_rd_channel,
      output tbl_rd_shadow, clip_rd_index, clip_clear, clip_clear_index, stats_capture,
      output stats_clip_pair,
      input stats_clip_data,
      input tbl_reject, tbl_pending, tbl_rd_map, tbl_rd_slot, clip_rd_count, boundary, frame_err,
      input frame_err_kind, acm_overrun
  );
  modport ingest(
      input tbl_wr, tbl_wr_channel, tbl_wr_map, tbl_wr_slot, tbl_commit, tbl_rd_channel,
      input tbl_rd_shadow, clip_rd_index, clip_clear, clip_clear_index, stats_capture,
      input stats_clip_pair,
      output stats_clip_data,
      output tbl_reject, tbl_pending, tbl_rd_map, tbl_rd_slot, clip_rd_count, boundary, frame_err,
      output frame_err_kind, acm_overrun
  );
endinterface
