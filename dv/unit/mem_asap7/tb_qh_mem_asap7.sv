module tb_qh_mem_asap7;

`ifndef QH_ASAP7
  initial $fatal(1, "QH_ASAP7 is not defined, so the wrappers would use their behavioural models");
`endif

  tb_qh_mem u_bench ();

endmodule
