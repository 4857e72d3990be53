interface qh_revert_if;
  import qh_pkg::*;

  logic [NumSlots-1:0] revert;
  logic [NumSlots-1:0] use_projected;
  logic [NumSlots-1:0] active_bank;

  modport sched(output revert, input use_projected, active_bank);
  modport wstore(input revert, output use_projected, active_bank);
endinterface
