// acm to sched, bfp and dma: a window has closed and its sums are readable
interface qh_close_if;
  import qh_pkg::*;

  logic valid;
  close_info_t info;

  modport source(output valid, info);
  modport sink(input valid, info);
endinterface
