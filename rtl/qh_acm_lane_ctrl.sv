module qh_acm_lane_ctrl
  import qh_pkg::*;
#(
    parameter int unsigned AddrWidth = 11
) (
    input  logic                                                    clk,
    input  logic                                                    rst_n,
    input  logic                                                    stall,
    input  logic                                                    issue_valid,
    input  tri_row_idx_t                                            issue_row,
    input  logic         [    AddrWidth-1:0]                        issue_addr,
    input  slot_t                                                   issue_slot,
    input  logic                                                    issue_write_only,
    output logic                                                    load,
    output logic         [TriRowEntries-1:0][$clog2(NumInputs)-1:0] input_i,
    output logic         [TriRowEntries-1:0][$clog2(NumInputs)-1:0] input_j,
    output logic                                                    s2_write_only,
    input  logic         [TriRowEntries-1:0][         CovWidth-1:0] magnitude,
    output logic                                                    ram_re,
    output logic         [    AddrWidth-1:0]                        ram_raddr,
    output logic                                                    ram_we,
    output logic         [    AddrWidth-1:0]                        ram_waddr,
    output slot_t                                                   write_slot,
    output logic                                                    ahead1_valid,
    output logic         [    AddrWidth-1:0]                        ahead1_addr,
    output logic                                                    ahead2_valid,
    output logic         [    AddrWidth-1:0]                        ahead2_addr,
    output logic                                                    commit_valid,
    output slot_t                                                   commit_slot,
    output logic         [     CovWidth-1:0]                        commit_or,
    output logic                                                    empty
);

  localparam tri_row_idx_t LastRow = tri_row_idx_t'(TriRows - 1);

  typedef logic [AddrWidth-1:0] addr_t;
  typedef logic [CovWidth-1:0] mag_t;

  // pipeline row tag
  typedef struct packed {
    addr_t addr;
    slot_t slot;
    logic  first;
    logic  last;
  } tag_t;

  logic  s0_valid;
  logic  s1_valid;
  logic  s2_valid;
  logic  s3_valid;
  logic  s4_valid;
  logic  s0_write_only;
  logic  s1_write_only;
  tag_t  s0_tag;
  tag_t  s1_tag;
  tag_t  s2_tag;
  tag_t  s3_tag;
  slot_t s4_slot;
  logic  s4_first;
  logic  s4_last;

  mag_t  row_or;
  mag_t  row_or_q;
  mag_t  run_or_q;

  // operand select
  qh_tri_lut u_lut (
      .row    (issue_row),
      .input_i(input_i),
      .input_j(input_j)
  );

  assign load = !stall && issue_valid;

  always_ff @(posedge clk) begin
    if (load) begin
      s0_write_only <= issue_write_only;
      s0_tag <= '{
          addr: issue_addr,
          slot: issue_slot,
          first: issue_row == '0,
          last: issue_row == LastRow
      };
    end
  end

  // valid chain with port stall
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s0_valid <= 1'b0;
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
      s3_valid <= 1'b0;
      s4_valid <= 1'b0;
    end else begin
      if (!stall) begin
        s0_valid <= issue_valid;
      end
      s1_valid <= s0_valid && !stall;
      s2_valid <= s1_valid;
      s3_valid <= s2_valid;
      s4_valid <= s3_valid;
    end
  end

  always_ff @(posedge clk) begin
    s1_tag <= s0_tag;
    s2_tag <= s1_tag;
    s1_write_only <= s0_write_only;
    s2_write_only <= s1_write_only;
    s3_tag <= s2_tag;
    s4_slot <= s3_tag.slot;
    s4_first <= s3_tag.first;
    s4_last <= s3_tag.last;
  end

  // s0 accumulator read
  assign ram_re     = s0_valid && !stall && !s0_write_only;
  assign ram_raddr  = s0_tag.addr;

  // s3 write back, magnitude or
  assign ram_we     = s3_valid;
  assign ram_waddr  = s3_tag.addr;
  assign write_slot = s3_tag.slot;

  always_comb begin
    row_or = '0;
    for (int k = 0; k < TriRowEntries; k++) begin
      row_or |= magnitude[k];
    end
  end

  always_ff @(posedge clk) begin
    row_or_q <= row_or;
  end

  // s4 slot magnitude or
  always_ff @(posedge clk) begin
    if (s4_valid) begin
      run_or_q <= commit_or;
    end
  end

  assign commit_or    = (s4_first ? '0 : run_or_q) | row_or_q;
  assign commit_valid = s4_valid && s4_last;
  assign commit_slot  = s4_slot;

  assign ahead1_valid = s2_valid;
  assign ahead1_addr  = s2_tag.addr;
  assign ahead2_valid = s1_valid;
  assign ahead2_addr  = s1_tag.addr;
  assign empty        = !(s0_valid || s1_valid || s2_valid || s3_valid || s4_valid);

endmodule
