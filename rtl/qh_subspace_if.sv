interface qh_subspace_if;
  import qh_pkg::*;

  logic valid;
  solve_job_t job;
  rank_t rank;
  logic [MaxRank-1:0] kept;
  logic proj_busy;

  modport mgs(output valid, job, rank, kept, input proj_busy);
  modport proj(input valid, job, rank, kept, output proj_busy);
endinterface
