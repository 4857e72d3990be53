interface qh_mark_if;
  import qh_pkg::*;

  // pending marks, latched into a half's tags when its capture begins
  logic [NumSlots-1:0] start;
  logic [NumSlots-1:0] close;

  // marks set at the latest boundary, shown in the cycle after it
  logic [NumSlots-1:0] start_new;
  logic [NumSlots-1:0] close_new;

  // a captured half went to the acm with these marks, so they are no longer pending
  logic handover;
  logic [NumSlots-1:0] carried_start;
  logic [NumSlots-1:0] carried_close;

  // spectrum boundary, aligned with the sos beat
  logic boundary;

  modport sched(
      output start, close, start_new, close_new,
      input handover, carried_start, carried_close, boundary
  );
  modport ingest(
      input start, close, start_new, close_new,
      output handover, carried_start, carried_close, boundary
  );
endinterface
