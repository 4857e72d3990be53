interface qh_revert_if;
  import qh_pkg::*;

  logic [NumSlots-1:0] revert;
  logic [NumSlots-1:0] use_projected;

  modport sched(output revert, input use_projected);
  modport wstore(input revert, output use_projected);
endinterface
