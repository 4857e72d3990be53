module qh_acm
  import qh_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
          qh_snap_if.acm        snap,
          qh_close_if.source    close,
          qh_acc_rd_if.provider bfp_acc,
          qh_acc_rd_if.provider export_acc
);

  localparam int unsigned AccDepth = NumSlots * TriRows;
  localparam int unsigned AccAddrWidth = $clog2(AccDepth);

  typedef logic [AccAddrWidth-1:0] acc_addr_t;

  // snapshot loader
  logic load;
  logic [NumSlots-1:0] load_mask;
  logic next_ready;
  slot_t next_slot;
  logic swap;
  logic load_idle;
  sample_t [NumInputs-1:0] vector;

  // row issue
  logic stall;
  logic issue_valid;
  tri_row_idx_t issue_row;
  acc_addr_t issue_addr;
  slot_t issue_slot;
  logic issue_write_only;

  // accumulator ram
  logic pass_re;
  acc_addr_t pass_raddr;
  logic port_re;
  acc_addr_t port_raddr;
  acc_row_t ram_rdata;
  logic ram_we;
  acc_addr_t ram_waddr;
  acc_row_t ram_wdata;
  slot_t write_slot;
  logic ahead1_valid;
  acc_addr_t ahead1_addr;
  logic ahead2_valid;
  acc_addr_t ahead2_addr;

  // window state
  logic commit_valid;
  slot_t commit_slot;
  logic [CovWidth-1:0] commit_or;
  logic pipe_empty;
  logic [NumSlots-1:0] fresh;
  logic [NumSlots-1:0] readable;

  // port reads
  acc_row_t port_rdata;
  logic port_stale;

  qh_acm_ctrl #(
      .AddrWidth(AccAddrWidth)
  ) u_ctrl (
      .clk             (clk),
      .rst_n           (rst_n),
      .handover        (snap.handover),
      .tags            (snap.tags),
      .busy            (snap.busy),
      .load            (load),
      .load_mask       (load_mask),
      .next_ready      (next_ready),
      .next_slot       (next_slot),
      .swap            (swap),
      .load_idle       (load_idle),
      .stall           (stall),
      .issue_valid     (issue_valid),
      .issue_row       (issue_row),
      .issue_addr      (issue_addr),
      .issue_slot      (issue_slot),
      .issue_write_only(issue_write_only),
      .commit_valid    (commit_valid),
      .commit_slot     (commit_slot),
      .commit_or       (commit_or),
      .pipe_empty      (pipe_empty),
      .close_valid     (close.valid),
      .close_info      (close.info),
      .close_done      (close.done),
      .export_hold     (close.export_hold),
      .export_slot     (close.export_slot),
      .fresh           (fresh),
      .readable        (readable)
  );

  qh_acm_load u_load (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (load),
      .load_mask (load_mask),
      .swap      (swap),
      .rd_en     (snap.rd_en),
      .rd_slot   (snap.rd_slot),
      .rd_beat   (snap.rd_beat),
      .rd_data   (snap.rd_data),
      .next_ready(next_ready),
      .next_slot (next_slot),
      .vector    (vector),
      .idle      (load_idle)
  );

  qh_acm_lanes #(
      .AddrWidth(AccAddrWidth)
  ) u_lanes (
      .clk             (clk),
      .rst_n           (rst_n),
      .stall           (stall),
      .issue_valid     (issue_valid),
      .issue_row       (issue_row),
      .issue_addr      (issue_addr),
      .issue_slot      (issue_slot),
      .issue_write_only(issue_write_only),
      .vector          (vector),
      .ram_re          (pass_re),
      .ram_raddr       (pass_raddr),
      .ram_rdata       (ram_rdata),
      .ram_we          (ram_we),
      .ram_waddr       (ram_waddr),
      .ram_wdata       (ram_wdata),
      .write_slot      (write_slot),
      .ahead1_valid    (ahead1_valid),
      .ahead1_addr     (ahead1_addr),
      .ahead2_valid    (ahead2_valid),
      .ahead2_addr     (ahead2_addr),
      .commit_valid    (commit_valid),
      .commit_slot     (commit_slot),
      .commit_or       (commit_or),
      .empty           (pipe_empty)
  );

  qh_acm_rdport #(
      .AddrWidth(AccAddrWidth)
  ) u_rdport (
      .clk          (clk),
      .rst_n        (rst_n),
      .bfp_req      (bfp_acc.req),
      .bfp_slot     (bfp_acc.slot),
      .bfp_row      (bfp_acc.row),
      .bfp_gnt      (bfp_acc.gnt),
      .bfp_rvalid   (bfp_acc.rvalid),
      .export_req   (export_acc.req),
      .export_slot  (export_acc.slot),
      .export_row   (export_acc.row),
      .export_gnt   (export_acc.gnt),
      .export_rvalid(export_acc.rvalid),
      .rdata        (port_rdata),
      .stale        (port_stale),
      .fresh        (fresh),
      .readable     (readable),
      .ram_re       (port_re),
      .ram_raddr    (port_raddr),
      .ram_rdata    (ram_rdata),
      .ram_we       (ram_we),
      .ram_waddr    (ram_waddr),
      .ram_wdata    (ram_wdata),
      .ahead1_valid (ahead1_valid),
      .ahead1_addr  (ahead1_addr)
  );

  assign bfp_acc.rdata = port_rdata;
  assign bfp_acc.stale = port_stale;
  assign export_acc.rdata = port_rdata;
  assign export_acc.stale = port_stale;

  // a port read takes the ram in the cycle after its grant and holds the pass
  assign stall = port_re;

  qh_acm_store #(
      .Depth(AccDepth)
  ) u_store (
      .clk       (clk),
      .pass_re   (pass_re),
      .pass_raddr(pass_raddr),
      .port_re   (port_re),
      .port_raddr(port_raddr),
      .ram_rdata (ram_rdata),
      .ram_we    (ram_we),
      .ram_waddr (ram_waddr),
      .ram_wdata (ram_wdata)
  );

endmodule
