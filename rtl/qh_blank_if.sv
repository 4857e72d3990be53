interface qh_blank_if;
  import qh_pkg::*;

  // ingest: where the snapshot whose beat 3 is on the beat stream is captured
  logic  capture;
  logic  capture_half;

  // blank: decision of a captured snapshot, for its own half
  logic  decision;
  logic  decision_half;
  slot_t decision_slot;
  logic  decision_blanked;

  modport ingest(
      output capture, capture_half,
      input decision, decision_half, decision_slot,
      input decision_blanked
  );
  modport blank(
      input capture, capture_half,
      output decision, decision_half, decision_slot,
      output decision_blanked
  );
endinterface
