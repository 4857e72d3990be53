module qh_acm_lanes
  import qh_pkg::*;
#(
    parameter int unsigned AddrWidth = 11
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         stall,
    input  logic                         issue_valid,
    input  tri_row_idx_t                 issue_row,
    input  logic         [AddrWidth-1:0] issue_addr,
    input  slot_t                        issue_slot,
    input  logic                         issue_write_only,
    input  sample_t      [NumInputs-1:0] vector,
    output logic                         ram_re,
    output logic         [AddrWidth-1:0] ram_raddr,
    input  acc_row_t                     ram_rdata,
    output logic                         ram_we,
    output logic         [AddrWidth-1:0] ram_waddr,
    output acc_row_t                     ram_wdata,
    output slot_t                        write_slot,
    output logic                         ahead1_valid,
    output logic         [AddrWidth-1:0] ahead1_addr,
    output logic                         ahead2_valid,
    output logic         [AddrWidth-1:0] ahead2_addr,
    output logic                         commit_valid,
    output slot_t                        commit_slot,
    output logic         [ CovWidth-1:0] commit_or,
    output logic                         empty
);

  localparam int unsigned IndexWidth = $clog2(NumInputs);

  typedef logic [CovWidth-1:0] mag_t;

  logic [TriRowEntries-1:0][IndexWidth-1:0] input_i;
  logic [TriRowEntries-1:0][IndexWidth-1:0] input_j;
  logic load;
  logic s2_write_only;
  acc_row_t sum;
  mag_t [TriRowEntries-1:0] magnitude;

  qh_acm_lane_ctrl #(
      .AddrWidth(AddrWidth)
  ) u_ctrl (
      .clk             (clk),
      .rst_n           (rst_n),
      .stall           (stall),
      .issue_valid     (issue_valid),
      .issue_row       (issue_row),
      .issue_addr      (issue_addr),
      .issue_slot      (issue_slot),
      .issue_write_only(issue_write_only),
      .load            (load),
      .input_i         (input_i),
      .input_j         (input_j),
      .s2_write_only   (s2_write_only),
      .magnitude       (magnitude),
      .ram_re          (ram_re),
      .ram_raddr       (ram_raddr),
      .ram_we          (ram_we),
      .ram_waddr       (ram_waddr),
      .write_slot      (write_slot),
      .ahead1_valid    (ahead1_valid),
      .ahead1_addr     (ahead1_addr),
      .ahead2_valid    (ahead2_valid),
      .ahead2_addr     (ahead2_addr),
      .commit_valid    (commit_valid),
      .commit_slot     (commit_slot),
      .commit_or       (commit_or),
      .empty           (empty)
  );

  for (genvar k = 0; k < TriRowEntries; k++) begin : g_entry
    qh_acm_entry u_entry (
        .clk       (clk),
        .load      (load),
        .index_i   (input_i[k]),
        .index_j   (input_j[k]),
        .vector    (vector),
        .write_only(s2_write_only),
        .acc       (ram_rdata[k]),
        .sum       (sum[k]),
        .magnitude (magnitude[k])
    );
  end

  assign ram_wdata = sum;

endmodule
