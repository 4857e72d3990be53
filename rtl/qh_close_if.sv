interface qh_close_if;
  import qh_pkg::*;

  logic valid;
  close_info_t info;

  // sched: every reader that must finish before the slot is written again has done so
  logic done;

  // dma: the export is still reading the rows of this slot's latest close
  logic export_hold;
  slot_t export_slot;

  modport source(output valid, info, input done, export_hold, export_slot);
  modport sched(input valid, info, output done);
  modport sink(input valid, info);
  modport exporter(input valid, info, output export_hold, export_slot);
endinterface
