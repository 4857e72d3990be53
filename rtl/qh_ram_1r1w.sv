module qh_ram_1r1w #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 256
) (
    input  logic                     clk,
    input  logic                     re,
    input  logic [$clog2(Depth)-1:0] raddr,
    output logic [        Width-1:0] rdata,
    input  logic                     we,
    input  logic [$clog2(Depth)-1:0] waddr,
    input  logic [        Width-1:0] wdata
);

  localparam int unsigned FlopLimit = 4096;
  localparam bit UseFlops = Width * Depth <= FlopLimit;

`ifdef QH_ASAP7

  localparam int unsigned AddrWidth = $clog2(Depth);

  // large and small register-file macros
  localparam int unsigned LargeWidth = 64;
  localparam int unsigned LargeDepth = 128;
  localparam int unsigned SmallWidth = 46;
  localparam int unsigned SmallDepth = 32;
  localparam int unsigned LargeCols = (Width + LargeWidth - 1) / LargeWidth;
  localparam int unsigned SmallCols = (Width + SmallWidth - 1) / SmallWidth;
  localparam int unsigned LargeBits = LargeWidth * LargeDepth;
  localparam int unsigned SmallBits = SmallWidth * SmallDepth;

  // rows left over below a small macro's depth
  function automatic int unsigned tail_rows(int unsigned rows);
    int unsigned tail;
    tail = rows % SmallDepth;
    return tail * Width <= FlopLimit ? tail : 0;
  endfunction

  function automatic int unsigned small_rows(int unsigned rows);
    return ((rows - tail_rows(rows) + SmallDepth - 1) / SmallDepth) * SmallDepth;
  endfunction

  function automatic int unsigned plan_bits(int unsigned large_rows);
    int unsigned rest;
    rest = Depth > large_rows ? Depth - large_rows : 0;
    return (large_rows / LargeDepth) * LargeCols * LargeBits + (small_rows(
        rest
    ) / SmallDepth) * SmallCols * SmallBits + tail_rows(
        rest
    ) * Width;
  endfunction

  // large macros for whole 128-row blocks, rounded up, or not at all
  function automatic int unsigned best_large_rows();
    int unsigned down;
    int unsigned up;
    int unsigned best;
    down = (Depth / LargeDepth) * LargeDepth;
    up   = ((Depth + LargeDepth - 1) / LargeDepth) * LargeDepth;
    best = down;
    if (plan_bits(up) < plan_bits(best)) begin
      best = up;
    end
    if (plan_bits(0) < plan_bits(best)) begin
      best = 0;
    end
    return best;
  endfunction

  localparam int unsigned LargeRows = best_large_rows();
  localparam int unsigned RestRows = Depth > LargeRows ? Depth - LargeRows : 0;
  localparam int unsigned TailRows = tail_rows(RestRows);
  localparam int unsigned SmallRows = small_rows(RestRows);
  localparam int unsigned LargeBlocks = LargeRows / LargeDepth;
  localparam int unsigned SmallBlocks = SmallRows / SmallDepth;
  localparam int unsigned TailBase = LargeRows + SmallRows;
  localparam int unsigned LargeAddrWidth = $clog2(LargeDepth);
  localparam int unsigned SmallAddrWidth = $clog2(SmallDepth);
  localparam int unsigned TailAddrWidth = TailRows > 1 ? $clog2(TailRows) : 1;

  typedef enum logic [1:0] {
    SegLarge,
    SegSmall,
    SegTail
  } segment_e;

  if (!UseFlops) begin : g_macro
    segment_e rseg;
    segment_e wseg;
    segment_e rseg_q;
    logic [AddrWidth-1:0] rblock;
    logic [AddrWidth-1:0] wblock;
    logic [AddrWidth-1:0] rblock_q;
    logic [Width-1:0] large_rdata;
    logic [Width-1:0] small_rdata;
    logic [Width-1:0] tail_rdata;

    // segments are aligned, so the block index is a bit slice
    always_comb begin
      if (int'(raddr) < int'(LargeRows)) begin
        rseg   = SegLarge;
        rblock = AddrWidth'(32'(raddr) >> LargeAddrWidth);
      end else if (int'(raddr) < int'(TailBase)) begin
        rseg   = SegSmall;
        rblock = AddrWidth'((32'(raddr) - LargeRows) >> SmallAddrWidth);
      end else begin
        rseg   = SegTail;
        rblock = '0;
      end
      if (int'(waddr) < int'(LargeRows)) begin
        wseg   = SegLarge;
        wblock = AddrWidth'(32'(waddr) >> LargeAddrWidth);
      end else if (int'(waddr) < int'(TailBase)) begin
        wseg   = SegSmall;
        wblock = AddrWidth'((32'(waddr) - LargeRows) >> SmallAddrWidth);
      end else begin
        wseg   = SegTail;
        wblock = '0;
      end
    end

    always_ff @(posedge clk) begin
      if (re) begin
        rseg_q   <= rseg;
        rblock_q <= rblock;
      end
    end

    if (LargeBlocks > 0) begin : g_large
      localparam int unsigned PadWidth = LargeCols * LargeWidth;
      logic [PadWidth-1:0] wdata_pad;
      logic [LargeBlocks-1:0][PadWidth-1:0] block_rdata;
      assign wdata_pad = PadWidth'(wdata);

      for (genvar block = 0; block < LargeBlocks; block++) begin : g_block
        logic ren;
        logic wen;
        assign ren = re && rseg == SegLarge && rblock == AddrWidth'(block);
        assign wen = we && wseg == SegLarge && wblock == AddrWidth'(block);

        for (genvar col = 0; col < LargeCols; col++) begin : g_col
          fakeregfile_128x64 u_macro (
              .rclk(clk),
              .ren_in(ren),
              .raddr_in(LargeAddrWidth'(raddr)),
              .rdata_out(block_rdata[block][col*LargeWidth+:LargeWidth]),
              .wclk(clk),
              .wen_in(wen),
              .waddr_in(LargeAddrWidth'(waddr)),
              .wdata_in(wdata_pad[col*LargeWidth+:LargeWidth]),
              .wmask_in({LargeWidth{1'b1}})
          );
        end
      end

      assign large_rdata = block_rdata[rblock_q][Width-1:0];
    end else begin : g_no_large
      assign large_rdata = '0;
    end

    if (SmallBlocks > 0) begin : g_small
      localparam int unsigned PadWidth = SmallCols * SmallWidth;
      logic [PadWidth-1:0] wdata_pad;
      logic [SmallBlocks-1:0][PadWidth-1:0] block_rdata;
      assign wdata_pad = PadWidth'(wdata);

      for (genvar block = 0; block < SmallBlocks; block++) begin : g_block
        logic ren;
        logic wen;
        assign ren = re && rseg == SegSmall && rblock == AddrWidth'(block);
        assign wen = we && wseg == SegSmall && wblock == AddrWidth'(block);

        for (genvar col = 0; col < SmallCols; col++) begin : g_col
          fakeregfile_32x46 u_macro (
              .rclk(clk),
              .ren_in(ren),
              .raddr_in(SmallAddrWidth'(raddr)),
              .rdata_out(block_rdata[block][col*SmallWidth+:SmallWidth]),
              .wclk(clk),
              .wen_in(wen),
              .waddr_in(SmallAddrWidth'(waddr)),
              .wdata_in(wdata_pad[col*SmallWidth+:SmallWidth]),
              .wmask_in({SmallWidth{1'b1}})
          );
        end
      end

      assign small_rdata = block_rdata[rblock_q][Width-1:0];
    end else begin : g_no_small
      assign small_rdata = '0;
    end

    if (TailRows > 0) begin : g_tail
      logic [Width-1:0] mem[TailRows];
      logic [TailAddrWidth-1:0] rrow;
      logic [TailAddrWidth-1:0] wrow;
      assign rrow = TailAddrWidth'(32'(raddr) - TailBase);
      assign wrow = TailAddrWidth'(32'(waddr) - TailBase);

      always_ff @(posedge clk) begin
        if (we && wseg == SegTail) begin
          mem[wrow] <= wdata;
        end
        if (re && rseg == SegTail) begin
          tail_rdata <= we && waddr == raddr ? 'x : mem[rrow];
        end
      end
    end else begin : g_no_tail
      assign tail_rdata = '0;
    end

    always_comb begin
      case (rseg_q)
        SegLarge: rdata = large_rdata;
        SegSmall: rdata = small_rdata;
        default:  rdata = tail_rdata;
      endcase
    end
  end

`else

  if (!UseFlops) begin : g_model
    logic [Width-1:0] mem[Depth];

    always_ff @(posedge clk) begin
      if (we) begin
        mem[waddr] <= wdata;
      end
      if (re) begin
        rdata <= we && waddr == raddr ? 'x : mem[raddr];
      end
    end
  end

`endif

  if (UseFlops) begin : g_flops
    logic [Width-1:0] mem[Depth];

    always_ff @(posedge clk) begin
      if (we) begin
        mem[waddr] <= wdata;
      end
      if (re) begin
        rdata <= we && waddr == raddr ? 'x : mem[raddr];
      end
    end
  end

endmodule
