interface qh_bf_csr_if;
  logic drop;
  logic sent;
  logic aborted;

  modport regs(input drop, sent, aborted);
  modport bf(output drop, sent, aborted);
endinterface
