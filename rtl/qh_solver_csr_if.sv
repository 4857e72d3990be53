interface qh_solver_csr_if;
  import qh_pkg::*;

  // mgs finished a solve
  logic solve_done;
  slot_t solve_slot;
  rank_t solve_rank;
  logic [7:0] solve_iterations;

  // kept columns, their eigenvalues and the noise eigenvalue in covariance units
  logic [MaxRank-1:0] solve_kept;
  binary32_t [MaxRank-1:0] solve_lambda;
  binary32_t solve_sigma;

  // proj saturations after a clamped shift, this many in one cycle
  logic [3:0] sat_count;

  modport regs(
      input solve_done, solve_slot, solve_rank, solve_iterations, solve_kept, solve_lambda,
      input solve_sigma, sat_count
  );
  modport mgs(
      output solve_done, solve_slot, solve_rank, solve_iterations, solve_kept, solve_lambda,
      output solve_sigma
  );
  modport proj(output sat_count);
endinterface
