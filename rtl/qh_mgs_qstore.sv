module qh_mgs_qstore
  import qh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // sequencer port, served at once
    input  logic                       seq_en,
    input  logic                       seq_we,
    input  logic [QstoreAddrWidth-1:0] seq_addr,
    input  logic [QstoreWordWidth-1:0] seq_wdata,
    output logic [QstoreWordWidth-1:0] seq_rdata,

    // warm-start valid bits
    input  logic                 valid_wr,
    input  slot_t                valid_slot,
    input  logic  [ VecCols-1:0] valid_data,
    output logic  [ VecCols-1:0] valid_bits,
    input  logic  [NumSlots-1:0] remap,

    // host reads in free cycles
    qh_hostrd_if.mem hostrd
);

  localparam int unsigned ElemSelWidth = 2;

  logic [NumSlots-1:0][VecCols-1:0] valid_q;
  logic host_pending_q;
  logic host_read_q;
  logic host_rvalid_q;
  logic [ElemSelWidth-1:0] host_elem_q;
  logic [31:0] host_rdata_q;
  logic host_go;

  logic ram_en;
  logic ram_we;
  logic [QstoreAddrWidth-1:0] ram_addr;
  logic [QstoreWordWidth-1:0] ram_rdata;

  assign host_go  = host_pending_q && !seq_en;
  assign ram_en   = seq_en || host_go;
  assign ram_we   = seq_en && seq_we;
  assign ram_addr = seq_en ? seq_addr : hostrd.addr[QstoreHostAddrWidth-1:ElemSelWidth];

  qh_ram_1rw #(
      .Width(QstoreWordWidth),
      .Depth(QstoreDepth)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(seq_wdata),
      .rdata(ram_rdata)
  );

  assign seq_rdata = ram_rdata;

  // host read window
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_pending_q <= 1'b0;
      host_read_q    <= 1'b0;
      host_rvalid_q  <= 1'b0;
      host_elem_q    <= '0;
    end else begin
      host_rvalid_q <= host_read_q;
      host_read_q   <= host_go;
      if (hostrd.req) begin
        host_pending_q <= 1'b1;
        host_elem_q    <= hostrd.addr[ElemSelWidth-1:0];
      end else if (host_go) begin
        host_pending_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (host_read_q) begin
      host_rdata_q <= ram_rdata[host_elem_q*32+:32];
    end
  end

  assign hostrd.rvalid = host_rvalid_q && rst_n;
  assign hostrd.rdata  = host_rdata_q;

  // a remap clears the slot, winning over a write in the same cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      for (int s = 0; s < NumSlots; s++) begin
        if (remap[s]) begin
          valid_q[s] <= '0;
        end else if (valid_wr && valid_slot == slot_t'(s)) begin
          valid_q[s] <= valid_data;
        end
      end
    end
  end

  assign valid_bits = valid_q[valid_slot];

endmodule
