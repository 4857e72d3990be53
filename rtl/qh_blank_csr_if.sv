interface qh_blank_csr_if;
  import qh_pkg::*;

  // register values, sampled by the detectors at each boundary
  blank_cfg_t cfg;

  // one pulse per blanked snapshot and per re-seed
  logic blanked;
  logic reseed;

  modport regs(output cfg, input blanked, reseed);
  modport blank(input cfg, output blanked, reseed);
endinterface
