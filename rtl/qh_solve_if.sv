// sched to bfp: start a solve on a slot whose close is being read out
interface qh_solve_if;
  import qh_pkg::*;

  logic start;
  solve_job_t job;

  modport sched(output start, job);
  modport bfp(input start, job);
endinterface
