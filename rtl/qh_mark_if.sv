interface qh_mark_if;
  import qh_pkg::*;

  // pending marks, latched into a half's tags when its capture begins
  logic [NumSlots-1:0] start;
  logic [NumSlots-1:0] close;

  // a captured half went to the acm with these marks, so they are no longer pending
  logic handover;
  logic [NumSlots-1:0] carried_start;
  logic [NumSlots-1:0] carried_close;

  // spectrum boundary, aligned with the sos beat
  logic boundary;

  modport sched(output start, close, input handover, carried_start, carried_close, boundary);
  modport ingest(input start, close, output handover, carried_start, carried_close, boundary);
endinterface
