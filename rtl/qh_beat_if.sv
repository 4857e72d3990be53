interface qh_beat_if;
  import qh_pkg::*;

  logic valid;
  beat_data_t data;
  channel_t channel;
  beat_t beat;
  logic sos;
  logic slot_hit;
  slot_t slot;

  // spectrum aborted by a framing error, pulses without a beat
  logic abort;

  modport source(output valid, data, channel, beat, sos, slot_hit, slot, abort);
  modport sink(input valid, data, channel, beat, sos, slot_hit, slot, abort);
  modport monitor(input valid, channel, beat, sos, slot_hit, slot, abort);
endinterface
