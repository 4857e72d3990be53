module qh_bfp_trace
  import qh_pkg::*;
#(
    parameter int unsigned TraceWidth = CovWidth + 8
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          clear,
    input  logic                          in_valid,
    input  logic                          in_last,
    input  tri_row_idx_t                  in_row,
    input  acc_row_t                      in_data,
    output logic                          out_valid,
    output logic         [TraceWidth-1:0] trace
);

  // diagonal parts are summed as separate 16-bit halves so that no adder in the
  // tree or the accumulator is wider than 24 bits
  localparam int unsigned HalfWidth = CovWidth / 2;
  localparam int unsigned LevelCount = $clog2(TriRowEntries);
  localparam int unsigned SumWidth = HalfWidth + LevelCount;
  localparam int unsigned AccWidth = HalfWidth + $clog2(NumInputs);
  localparam int unsigned TopWidth = TraceWidth - HalfWidth;
  localparam int unsigned Depth = LevelCount + 1;

  typedef logic [SumWidth-1:0] low_t;
  typedef logic signed [SumWidth-1:0] high_t;

  logic [TriRowEntries-1:0][$clog2(NumInputs)-1:0] input_i;
  logic [TriRowEntries-1:0][$clog2(NumInputs)-1:0] input_j;

  // heap-ordered tree nodes
  low_t [2*TriRowEntries-1:1] low_q;
  high_t [2*TriRowEntries-1:1] high_q;
  logic [Depth-1:0] valid_q;
  logic [Depth-1:0] last_q;
  logic [AccWidth-1:0] low_acc_q;
  logic signed [AccWidth-1:0] high_acc_q;
  logic done_q;
  logic out_valid_q;
  logic [TraceWidth-1:0] trace_q;

  qh_tri_lut u_lut (
      .row    (in_row),
      .input_i(input_i),
      .input_j(input_j)
  );

  // diagonal lanes and tree
  always_ff @(posedge clk) begin
    for (int k = 0; k < TriRowEntries; k++) begin
      if (input_i[k] == input_j[k]) begin
        low_q[TriRowEntries+k]  <= low_t'(in_data[k].re[HalfWidth-1:0]);
        high_q[TriRowEntries+k] <= high_t'(signed'(in_data[k].re[CovWidth-1:HalfWidth]));
      end else begin
        low_q[TriRowEntries+k]  <= '0;
        high_q[TriRowEntries+k] <= '0;
      end
    end
    for (int n = 1; n < TriRowEntries; n++) begin
      low_q[n]  <= low_q[2*n] + low_q[2*n+1];
      high_q[n] <= high_q[2*n] + high_q[2*n+1];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
      last_q  <= '0;
    end else begin
      valid_q <= {valid_q[Depth-2:0], in_valid};
      last_q  <= {last_q[Depth-2:0], in_valid && in_last};
    end
  end

  // accumulate over the rows
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      low_acc_q   <= '0;
      high_acc_q  <= '0;
      done_q      <= 1'b0;
      out_valid_q <= 1'b0;
      trace_q     <= '0;
    end else begin
      if (clear) begin
        low_acc_q  <= '0;
        high_acc_q <= '0;
      end else if (valid_q[Depth-1]) begin
        low_acc_q  <= low_acc_q + AccWidth'(low_q[1]);
        high_acc_q <= high_acc_q + AccWidth'(high_q[1]);
      end
      done_q <= valid_q[Depth-1] && last_q[Depth-1];
      out_valid_q <= done_q;
      if (done_q) begin
        trace_q <= {
          TopWidth'(high_acc_q) + TopWidth'(low_acc_q[AccWidth-1:HalfWidth]),
          low_acc_q[HalfWidth-1:0]
        };
      end
    end
  end

  assign out_valid = out_valid_q;
  assign trace = trace_q;

endmodule
