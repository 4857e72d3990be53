interface qh_matrix_if;
  import qh_pkg::*;

  logic valid;
  solve_job_t job;
  logic [ExpWidth-1:0] exponent;
  logic [CovWidth+8-1:0] trace;
  logic zero;

  modport bfp(output valid, job, exponent, trace, zero);
  modport mgs(input valid, job, exponent, trace, zero);
endinterface
