module qh_fifo #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 16
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       push,
    input  logic [          Width-1:0] wdata,
    output logic                       full,
    input  logic                       pop,
    output logic [          Width-1:0] rdata,
    output logic                       empty,
    output logic [$clog2(Depth+1)-1:0] count
);

  localparam int unsigned FlopLimit = 4096;
  localparam bit UseRam = Width * Depth > FlopLimit;
  localparam int unsigned PtrWidth = Depth > 1 ? $clog2(Depth) : 1;
  localparam int unsigned CountWidth = $clog2(Depth + 1);

  logic do_push;
  logic do_pop;

  assign do_push = push && !full;
  assign do_pop = pop && !empty;
  assign full = count == CountWidth'(Depth);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= '0;
    end else if (do_push && !do_pop) begin
      count <= count + 1'b1;
    end else if (do_pop && !do_push) begin
      count <= count - 1'b1;
    end
  end

  if (!UseRam) begin : g_flops
    logic [Width-1:0] mem[Depth];
    logic [PtrWidth-1:0] wr_ptr;
    logic [PtrWidth-1:0] rd_ptr;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        wr_ptr <= '0;
        rd_ptr <= '0;
      end else begin
        if (do_push) begin
          wr_ptr <= wr_ptr == PtrWidth'(Depth - 1) ? '0 : wr_ptr + 1'b1;
        end
        if (do_pop) begin
          rd_ptr <= rd_ptr == PtrWidth'(Depth - 1) ? '0 : rd_ptr + 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (do_push) begin
        mem[wr_ptr] <= wdata;
      end
    end

    assign rdata = mem[rd_ptr];
    assign empty = count == '0;

  end else begin : g_ram
    // the head entry sits either in the ram's output latch or, when it was
    // pushed into an empty fifo, in the read-ahead register
    typedef enum logic [1:0] {
      HeadNone,
      HeadRam,
      HeadReg
    } head_e;

    head_e head;
    logic [Width-1:0] ahead;
    logic [Width-1:0] ram_rdata;
    logic [PtrWidth-1:0] wr_ptr;
    logic [PtrWidth-1:0] rd_ptr;
    logic [CountWidth-1:0] stored;
    logic head_free;
    logic ram_read;
    logic to_ahead;
    logic ram_write;

    // the head leaves this cycle or is already gone
    assign head_free = head == HeadNone || do_pop;
    assign ram_read  = head_free && stored != '0;
    assign to_ahead  = do_push && head_free && stored == '0;
    assign ram_write = do_push && !to_ahead;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        head   <= HeadNone;
        wr_ptr <= '0;
        rd_ptr <= '0;
        stored <= '0;
      end else begin
        if (ram_read) begin
          head <= HeadRam;
        end else if (to_ahead) begin
          head <= HeadReg;
        end else if (do_pop) begin
          head <= HeadNone;
        end

        if (ram_write) begin
          wr_ptr <= wr_ptr == PtrWidth'(Depth - 1) ? '0 : wr_ptr + 1'b1;
        end
        if (ram_read) begin
          rd_ptr <= rd_ptr == PtrWidth'(Depth - 1) ? '0 : rd_ptr + 1'b1;
        end
        if (ram_write && !ram_read) begin
          stored <= stored + 1'b1;
        end else if (ram_read && !ram_write) begin
          stored <= stored - 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (to_ahead) begin
        ahead <= wdata;
      end
    end

    // a read only takes entries written in earlier cycles, so it never
    // meets the write of the same cycle
    qh_ram_1r1w #(
        .Width(Width),
        .Depth(Depth)
    ) u_ram (
        .clk(clk),
        .re(ram_read),
        .raddr(rd_ptr),
        .rdata(ram_rdata),
        .we(ram_write),
        .waddr(wr_ptr),
        .wdata(wdata)
    );

    assign rdata = head == HeadReg ? ahead : ram_rdata;
    assign empty = head == HeadNone;
  end

endmodule
