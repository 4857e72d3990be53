interface qh_vec_if;
  import qh_pkg::*;

  logic req;
  logic gnt;
  vec_cmd_t cmd;

  // dot, xmq, read and matvec answer with one pulse each
  logic rsp_valid;
  vec_rsp_t rsp;

  modport requester(output req, cmd, input gnt, rsp_valid, rsp);
  modport engine(input req, cmd, output gnt, rsp_valid, rsp);
  modport monitor(input req, cmd, gnt, rsp_valid, rsp);
endinterface
