interface qh_wread_if;
  import qh_pkg::*;

  logic req;
  channel_t channel;
  beat_t beat;
  logic sos;
  logic slot_hit;
  slot_t slot;

  // WeightReadLatency cycles after req
  logic rvalid;
  weight_row_t row;
  shift_word_t shift;
  logic loaded;

  modport requester(
      output req, channel, beat, sos, slot_hit, slot,
      input rvalid, row, shift, loaded
  );
  modport provider(
      input req, channel, beat, sos, slot_hit, slot,
      output rvalid, row, shift, loaded
  );
endinterface
