interface qh_wstore_csr_if;
  import qh_pkg::*;

  logic commit_applied;
  logic commit_discarded;
  logic group_done;

  modport regs(input commit_applied, commit_discarded, group_done);
  modport wstore(output commit_applied, commit_discarded, group_done);
endinterface
