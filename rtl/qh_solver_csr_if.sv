interface qh_solver_csr_if;
  import qh_pkg::*;

  // mgs finished a solve
  logic solve_done;
  slot_t solve_slot;
  rank_t solve_rank;
  logic [7:0] solve_iterations;

  // proj saturations after a clamped shift, this many in one cycle
  logic [3:0] sat_count;

  modport regs(input solve_done, solve_slot, solve_rank, solve_iterations, sat_count);
  modport mgs(output solve_done, solve_slot, solve_rank, solve_iterations);
  modport proj(output sat_count);
endinterface
