interface qh_solve_if;
  import qh_pkg::*;

  logic start;
  solve_job_t job;

  // bfp is still reading the closed rows from the acm
  logic reading;

  modport sched(output start, job, input reading);
  modport bfp(input start, job, output reading);
endinterface
