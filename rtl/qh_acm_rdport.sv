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
    input  logic         [AddrWidth-1:0] ahead1_addr
);

  localparam int unsigned RowShift = $clog2(TriRows - 1);

  typedef logic [AddrWidth-1:0] addr_t;

  // source of the newest row
  typedef enum logic [1:0] {
    SourceRam,
    SourceWriteNow,
    SourceWriteNext
  } source_e;

  typedef struct packed {
    logic valid;
    logic to_bfp;
    logic zero;
    logic stale;
  } request_t;

  typedef struct packed {
    request_t request;
    source_e  source;
  } read_t;

  logic granted;
  slot_t read_slot;
  tri_row_idx_t read_row;
  addr_t read_addr;
  request_t request_q;
  addr_t request_addr_q;
  source_e source;
  read_t read_q;
  acc_row_t forward_q;

  // solver readout before export
  assign bfp_gnt = rst_n && bfp_req;
  assign export_gnt = rst_n && export_req && !bfp_req;
  assign granted = bfp_gnt || export_gnt;

  assign read_slot = bfp_req ? bfp_slot : export_slot;
  assign read_row = bfp_req ? bfp_row : export_row;

  // row address, slot*33 + row
  assign read_addr = (addr_t'(read_slot) << RowShift) + addr_t'(read_slot) + addr_t'(read_row);

  // the ram is read the cycle after the grant to take the pass stall from a flop
  // rather than from the requests, while zero and stale are sampled at the grant
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_q <= '0;
    end else begin
      request_q <= '{
          valid: granted,
          to_bfp: bfp_req,
          zero: fresh[read_slot],
          stale: !readable[read_slot]
      };
    end
  end

  always_ff @(posedge clk) begin
    if (granted) begin
      request_addr_q <= read_addr;
    end
  end

  assign ram_re = request_q.valid;
  assign ram_raddr = request_addr_q;

  // s1 is not compared because a row there at the read was in s0 at the grant,
  // and its ram copy from before the accumulation is the one returned
  always_comb begin
    source = SourceRam;
    if (ahead1_valid && ahead1_addr == request_addr_q) begin
      source = SourceWriteNext;
    end else if (ram_we && ram_waddr == request_addr_q) begin
      source = SourceWriteNow;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_q <= '0;
    end else begin
      read_q <= '{request: request_q, source: source};
    end
  end

  // a row written in the read cycle is missed by the ram
  always_ff @(posedge clk) begin
    if (request_q.valid && source == SourceWriteNow) begin
      forward_q <= ram_wdata;
    end
  end

  always_comb begin
    if (read_q.request.zero) begin
      rdata = '0;
    end else begin
      case (read_q.source)
        SourceWriteNext: rdata = ram_wdata;
        SourceWriteNow:  rdata = forward_q;
        default:         rdata = ram_rdata;
      endcase
    end
  end

  assign stale = read_q.request.stale;
  assign bfp_rvalid = rst_n && read_q.request.valid && read_q.request.to_bfp;
  assign export_rvalid = rst_n && read_q.request.valid && !read_q.request.to_bfp;

endmodule
