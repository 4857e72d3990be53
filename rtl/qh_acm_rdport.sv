module qh_acm_rdport
  import qh_pkg::*;
#(
    parameter int unsigned AddrWidth = 11
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         bfp_req,
    input  slot_t                        bfp_slot,
    input  tri_row_idx_t                 bfp_row,
    output logic                         bfp_gnt,
    output logic                         bfp_rvalid,
    input  logic                         export_req,
    input  slot_t                        export_slot,
    input  tri_row_idx_t                 export_row,
    output logic                         export_gnt,
    output logic                         export_rvalid,
    output acc_row_t                     rdata,
    output logic                         stale,
    input  logic         [ NumSlots-1:0] fresh,
    input  logic         [ NumSlots-1:0] readable,
    output logic                         ram_re,
    output logic         [AddrWidth-1:0] ram_raddr,
    input  acc_row_t                     ram_rdata,
    input  logic                         ram_we,
    input  logic         [AddrWidth-1:0] ram_waddr,
    input  acc_row_t                     ram_wdata,
    input  logic                         ahead1_valid,
    input  logic         [AddrWidth-1:0] ahead1_addr,
    input  logic                         ahead2_valid,
    input  logic         [AddrWidth-1:0] ahead2_addr
);

  localparam int unsigned RowShift = $clog2(TriRows - 1);

  typedef logic [AddrWidth-1:0] addr_t;

  // where the newest value of the row is when the read completes
  typedef enum logic [1:0] {
    SourceRam,
    SourceWriteNow,
    SourceWrite1,
    SourceWrite2
  } source_e;

  typedef struct packed {
    logic    valid;
    logic    to_bfp;
    logic    zero;
    logic    stale;
    source_e source;
  } read_t;

  logic granted;
  slot_t read_slot;
  tri_row_idx_t read_row;
  addr_t read_addr;
  read_t read_now;
  read_t read1_q;
  read_t read2_q;
  acc_row_t forward_q;
  acc_row_t data_q;

  // the solver's readout wins over export
  assign bfp_gnt = rst_n && bfp_req;
  assign export_gnt = rst_n && export_req && !bfp_req;
  assign granted = bfp_gnt || export_gnt;

  assign read_slot = bfp_req ? bfp_slot : export_slot;
  assign read_row = bfp_req ? bfp_row : export_row;

  // 33 rows a slot, so the base is slot*32 + slot
  assign read_addr = (addr_t'(read_slot) << RowShift) + addr_t'(read_slot) + addr_t'(read_row);

  assign ram_re = granted;
  assign ram_raddr = read_addr;

  always_comb begin
    read_now = '{
        valid: granted,
        to_bfp: bfp_req,
        zero: fresh[read_slot],
        stale: !readable[read_slot],
        source: SourceRam
    };
    if (ahead2_valid && ahead2_addr == read_addr) begin
      read_now.source = SourceWrite2;
    end else if (ahead1_valid && ahead1_addr == read_addr) begin
      read_now.source = SourceWrite1;
    end else if (ram_we && ram_waddr == read_addr) begin
      read_now.source = SourceWriteNow;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read1_q <= '0;
      read2_q <= '0;
    end else begin
      read1_q <= read_now;
      read2_q <= read1_q;
    end
  end

  // A row written in the grant cycle is missed by the ram read, so the
  // write data is held for the next cycle.
  always_ff @(posedge clk) begin
    if (granted && read_now.source == SourceWriteNow) begin
      forward_q <= ram_wdata;
    end
  end

  always_ff @(posedge clk) begin
    if (read1_q.valid) begin
      if (read1_q.zero) begin
        data_q <= '0;
      end else begin
        case (read1_q.source)
          SourceWriteNow: data_q <= forward_q;
          SourceWrite1:   data_q <= ram_wdata;
          default:        data_q <= ram_rdata;
        endcase
      end
    end
  end

  // a row two cycles from its write is taken from the write port itself
  assign rdata = (read2_q.source == SourceWrite2 && !read2_q.zero) ? ram_wdata : data_q;
  assign stale = read2_q.stale;
  assign bfp_rvalid = rst_n && read2_q.valid && read2_q.to_bfp;
  assign export_rvalid = rst_n && read2_q.valid && !read2_q.to_bfp;

endmodule
