interface qh_revert_if;
  import qh_pkg::*;

  logic [NumSlots-1:0] revert;
  logic [NumSlots-1:0] use_projected;
  logic [NumSlots-1:0] active_bank;

  // the slot of the solve in flight was remapped after its close
  logic solve_remapped;

  modport sched(output revert, solve_remapped, input use_projected, active_bank);
  modport wstore(input revert, solve_remapped, output use_projected, active_bank);
endinterface
