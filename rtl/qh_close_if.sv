// acm to sched, bfp and dma: a window has closed and its sums are readable
interface qh_close_if;
  import qh_pkg::*;

  logic valid;
  close_info_t info;

  // sched: every reader that must finish before the slot is written again has done so
  logic done;

  modport source(output valid, info, input done);
  modport sched(input valid, info, output done);
  modport sink(input valid, info);
endinterface
