module qh_bfp
  import qh_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
          qh_close_if.sink       close,
          qh_solve_if.bfp        solve_req,
          qh_acc_rd_if.requester acc,
          qh_matrix_if.bfp       matrix,
          qh_tri_if.bfp          triangle
);

  localparam int unsigned TraceWidth = CovWidth + 8;
  localparam tri_row_idx_t LastRow = tri_row_idx_t'(TriRows - 1);

  typedef logic [ExpWidth-1:0] exponent_t;

  // smallest e with every magnitude below 2^(17+e), from the top bit of the or
  function automatic exponent_t block_exponent(logic [CovWidth-1:0] mag_or);
    exponent_t result;
    result = '0;
    for (int b = MantWidth - 1; b < CovWidth; b++) begin
      if (mag_or[b]) begin
        result = exponent_t'(b - (MantWidth - 2));
      end
    end
    return result;
  endfunction

  exponent_t close_exponent_q;
  logic close_zero_q;

  logic active_q;
  logic reading_q;
  logic req_q;
  tri_row_idx_t req_row_q;
  tri_row_idx_t return_row_q;
  solve_job_t job_q;
  exponent_t exponent_q;
  logic zero_q;
  logic matrix_valid_q;

  logic start;
  logic return_last;
  logic convert_valid;
  tri_row_idx_t convert_row;
  tri_row_t convert_data;
  logic trace_valid;
  logic [TraceWidth-1:0] trace;

  // latest close exponent
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      close_exponent_q <= '0;
      close_zero_q <= 1'b0;
    end else if (close.valid) begin
      close_exponent_q <= block_exponent(close.info.mag_or);
      close_zero_q <= close.info.mag_or == '0;
    end
  end

  assign start = solve_req.start && !active_q;
  assign return_last = acc.rvalid && return_row_q == LastRow;

  // row readout
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q       <= 1'b0;
      reading_q      <= 1'b0;
      req_q          <= 1'b0;
      req_row_q      <= '0;
      return_row_q   <= '0;
      job_q          <= '0;
      exponent_q     <= '0;
      zero_q         <= 1'b0;
      matrix_valid_q <= 1'b0;
    end else begin
      matrix_valid_q <= trace_valid;

      if (start) begin
        active_q     <= 1'b1;
        reading_q    <= 1'b1;
        req_q        <= 1'b1;
        req_row_q    <= '0;
        return_row_q <= '0;
        job_q        <= solve_req.job;
        exponent_q   <= close_exponent_q;
        zero_q       <= close_zero_q;
      end else begin
        if (req_q && acc.gnt) begin
          if (req_row_q == LastRow) begin
            req_q <= 1'b0;
          end else begin
            req_row_q <= req_row_q + 1'b1;
          end
        end
        if (acc.rvalid) begin
          return_row_q <= return_row_q + 1'b1;
        end
        if (return_last) begin
          reading_q <= 1'b0;
        end
        if (trace_valid) begin
          active_q <= 1'b0;
        end
      end
    end
  end

  assign acc.req = req_q && rst_n;
  assign acc.slot = job_q.slot;
  assign acc.row = req_row_q;
  assign solve_req.reading = reading_q && rst_n;

  // mantissa conversion
  qh_bfp_convert u_convert (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (acc.rvalid),
      .in_row   (return_row_q),
      .in_data  (acc.rdata),
      .exponent (exponent_q),
      .out_valid(convert_valid),
      .out_row  (convert_row),
      .out_data (convert_data)
  );

  qh_bfp_trace #(
      .TraceWidth(TraceWidth)
  ) u_trace (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (start),
      .in_valid (acc.rvalid),
      .in_last  (return_last),
      .in_row   (return_row_q),
      .in_data  (acc.rdata),
      .out_valid(trace_valid),
      .trace    (trace)
  );

  // triangle store
  qh_bfp_store u_store (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (convert_valid),
      .wr_row (convert_row),
      .wr_data(convert_data),
      .rd_en  (triangle.rd_en),
      .rd_row (triangle.rd_row),
      .rd_data(triangle.rd_data)
  );

  assign matrix.valid = matrix_valid_q && rst_n;
  assign matrix.job = job_q;
  assign matrix.exponent = exponent_q;
  assign matrix.trace = trace;
  assign matrix.zero = zero_q;

endmodule
