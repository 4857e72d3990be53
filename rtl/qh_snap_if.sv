interface qh_snap_if;
  import qh_pkg::*;

  logic handover;
  logic half;
  snap_tags_t tags;

  // the acm holds its half until it drops busy
  logic busy;

  // address {slot, beat}, data SnapReadLatency cycles after rd_en
  logic rd_en;
  slot_t rd_slot;
  beat_t rd_beat;
  beat_data_t rd_data;

  modport ingest(output handover, half, tags, rd_data, input busy, rd_en, rd_slot, rd_beat);
  modport acm(input handover, half, tags, rd_data, output busy, rd_en, rd_slot, rd_beat);
endinterface
