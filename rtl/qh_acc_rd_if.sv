interface qh_acc_rd_if;
  import qh_pkg::*;

  logic req;
  logic gnt;
  slot_t slot;
  tri_row_idx_t row;

  // AccReadLatency cycles after req && gnt; stale once the next pass has written the slot
  logic rvalid;
  acc_row_t rdata;
  logic stale;

  modport requester(output req, slot, row, input gnt, rvalid, rdata, stale);
  modport provider(input req, slot, row, output gnt, rvalid, rdata, stale);
endinterface
