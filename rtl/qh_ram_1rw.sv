module qh_ram_1rw #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 256
) (
    input  logic                     clk,
    input  logic                     en,
    input  logic                     we,
    input  logic [$clog2(Depth)-1:0] addr,
    input  logic [        Width-1:0] wdata,
    output logic [        Width-1:0] rdata
);

  localparam int unsigned FlopLimit = 4096;
  localparam bit UseFlops = Width * Depth <= FlopLimit;

`ifdef QH_ASAP7

  localparam int unsigned AddrWidth = $clog2(Depth);

  // platform macros, in order of preference on a tie
  localparam int unsigned NumKinds = 4;
  localparam int unsigned KindWidth[NumKinds] = '{256, 128, 64, 32};
  localparam int unsigned KindDepth[NumKinds] = '{256, 256, 128, 256};

  function automatic int unsigned tiles_of(int unsigned macro_width, int unsigned macro_depth);
    return ((Width + macro_width - 1) / macro_width) * ((Depth + macro_depth - 1) / macro_depth);
  endfunction

  function automatic int unsigned bits_of(int unsigned macro_width, int unsigned macro_depth);
    return tiles_of(macro_width, macro_depth) * macro_width * macro_depth;
  endfunction

  // fewest padded bits, then fewest instances
  function automatic int unsigned best_kind();
    int unsigned best;
    best = 0;
    for (int unsigned kind = 1; kind < NumKinds; kind++) begin
      if (bits_of(
              KindWidth[kind], KindDepth[kind]
          ) < bits_of(
              KindWidth[best], KindDepth[best]
          ) || (bits_of(
              KindWidth[kind], KindDepth[kind]
          ) == bits_of(
              KindWidth[best], KindDepth[best]
          ) && tiles_of(
              KindWidth[kind], KindDepth[kind]
          ) < tiles_of(
              KindWidth[best], KindDepth[best]
          ))) begin
        best = kind;
      end
    end
    return best;
  endfunction

  localparam int unsigned Kind = best_kind();
  localparam int unsigned MacroWidth = KindWidth[Kind];
  localparam int unsigned MacroDepth = KindDepth[Kind];
  localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
  localparam int unsigned Cols = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int unsigned RowSelWidth = Rows > 1 ? $clog2(Rows) : 1;
  localparam int unsigned PadWidth = Cols * MacroWidth;

  if (!UseFlops) begin : g_macro
    logic [PadWidth-1:0] wdata_pad;
    logic [Rows-1:0][PadWidth-1:0] tile_rdata;
    logic [MacroAddrWidth-1:0] macro_addr;
    logic [RowSelWidth-1:0] row_sel;
    logic [RowSelWidth-1:0] row_sel_q;

    assign wdata_pad = PadWidth'(wdata);

    if (AddrWidth > MacroAddrWidth) begin : g_rows
      assign row_sel = RowSelWidth'(addr[AddrWidth-1:MacroAddrWidth]);
      assign macro_addr = addr[MacroAddrWidth-1:0];
    end else begin : g_one_row
      assign row_sel = '0;
      assign macro_addr = MacroAddrWidth'(addr);
    end

    // row of the last read, so the idle rows need not drive
    always_ff @(posedge clk) begin
      if (en && !we) begin
        row_sel_q <= row_sel;
      end
    end

    for (genvar row = 0; row < Rows; row++) begin : g_row
      logic ce;
      assign ce = en && row_sel == RowSelWidth'(row);

      for (genvar col = 0; col < Cols; col++) begin : g_col
        logic [MacroWidth-1:0] wd;
        logic [MacroWidth-1:0] rd;
        assign wd = wdata_pad[col*MacroWidth+:MacroWidth];
        assign tile_rdata[row][col*MacroWidth+:MacroWidth] = rd;

        if (Kind == 0) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk(clk),
              .ce_in(ce),
              .we_in(we),
              .addr_in(macro_addr),
              .wd_in(wd),
              .rd_out(rd)
          );
        end else if (Kind == 1) begin : g_256x128
          fakeram_256x128 u_macro (
              .clk(clk),
              .ce_in(ce),
              .we_in(we),
              .addr_in(macro_addr),
              .wd_in(wd),
              .rd_out(rd)
          );
        end else if (Kind == 2) begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk(clk),
              .ce_in(ce),
              .we_in(we),
              .addr_in(macro_addr),
              .wd_in(wd),
              .rd_out(rd)
          );
        end else begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk(clk),
              .ce_in(ce),
              .we_in(we),
              .addr_in(macro_addr),
              .wd_in(wd),
              .rd_out(rd)
          );
        end
      end
    end

    assign rdata = tile_rdata[row_sel_q][Width-1:0];
  end

`else

  if (!UseFlops) begin : g_model
    logic [Width-1:0] mem[Depth];

    always_ff @(posedge clk) begin
      if (en && we) begin
        mem[addr] <= wdata;
      end
      if (en && !we) begin
        rdata <= mem[addr];
      end
    end
  end

`endif

  if (UseFlops) begin : g_flops
    logic [Width-1:0] mem[Depth];

    always_ff @(posedge clk) begin
      if (en && we) begin
        mem[addr] <= wdata;
      end
      if (en && !we) begin
        rdata <= mem[addr];
      end
    end
  end

endmodule
