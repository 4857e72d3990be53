interface qh_slotmap_if;
  import qh_pkg::*;

  logic [NumSlots-1:0] mapped;
  channel_t [NumSlots-1:0] channel;
  gen_t [NumSlots-1:0] gen;

  // slots whose mapping changed at this boundary, aligned with the sos beat
  logic [NumSlots-1:0] remap;

  modport source(output mapped, channel, gen, remap);
  modport monitor(input mapped, channel, gen, remap);
endinterface
