module qh_bfp_checker
  import qh_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        close_valid,
    input slot_t                       close_slot,
    input logic                        start,
    input slot_t                       start_slot,
    input logic                        reading,
    input logic                        active,
    input logic                        acc_req,
    input logic                        acc_gnt,
    input slot_t                       acc_slot,
    input tri_row_idx_t                acc_row,
    input logic                        acc_rvalid,
    input acc_row_t                    acc_rdata,
    input logic                        acc_stale,
    input logic         [ExpWidth-1:0] exponent,
    input logic                        convert_valid,
    input logic                        matrix_valid,
    input logic                        tri_rd_en,
    input tri_row_idx_t                tri_rd_row
);

  localparam int unsigned GrantWidth = $clog2(TriRows + 1);

  logic closed_q;
  slot_t closed_slot_q;
  logic [GrantWidth-1:0] grants_q;
  logic [GrantWidth-1:0] returns_q;
  logic in_range;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      closed_q      <= 1'b0;
      closed_slot_q <= '0;
      grants_q      <= '0;
      returns_q     <= '0;
    end else begin
      if (close_valid) begin
        closed_q      <= 1'b1;
        closed_slot_q <= close_slot;
      end
      if (start) begin
        grants_q  <= '0;
        returns_q <= '0;
      end else begin
        if (acc_req && acc_gnt) begin
          grants_q <= grants_q + 1'b1;
        end
        if (acc_rvalid) begin
          returns_q <= returns_q + 1'b1;
        end
      end
    end
  end

  // parts fit after shift
  always_comb begin
    in_range = 1'b1;
    for (int k = 0; k < TriRowEntries; k++) begin
      if ((acc_rdata[k].re >>> exponent) >= (1 <<< (MantWidth - 1))
          || (acc_rdata[k].re >>> exponent) < -(1 <<< (MantWidth - 1))
          || (acc_rdata[k].im >>> exponent) >= (1 <<< (MantWidth - 1))
          || (acc_rdata[k].im >>> exponent) < -(1 <<< (MantWidth - 1))) begin
        in_range = 1'b0;
      end
    end
  end

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !acc_req && !reading && !matrix_valid);

  // solve start
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !active);
  a_start_after_close :
  assert property (@(posedge clk) disable iff (!rst_n)
      start |-> closed_q && start_slot == closed_slot_q);
  a_start_reads :
  assert property (@(posedge clk) disable iff (!rst_n) start |=> reading && acc_req);

  // readout handshake
  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n) acc_req && !acc_gnt |=> acc_req && $stable(
      acc_slot
  ) && $stable(
      acc_row
  ));
  a_req_slot :
  assert property (@(posedge clk) disable iff (!rst_n) acc_req |-> acc_slot == closed_slot_q);
  a_return_while_reading :
  assert property (@(posedge clk) disable iff (!rst_n) acc_rvalid |-> reading);
  a_return_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) acc_rvalid |-> !acc_stale);
  a_return_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) acc_rvalid |-> in_range);
  a_all_rows_read :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      reading
  ) |-> grants_q == GrantWidth'(TriRows) && returns_q == GrantWidth'(TriRows));
  a_no_close_while_reading :
  assert property (@(posedge clk) disable iff (!rst_n) close_valid |-> !reading);

  // matrix result
  a_matrix_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) matrix_valid |=> !matrix_valid);
  a_matrix_written :
  assert property (@(posedge clk) disable iff (!rst_n) matrix_valid |-> !reading && !convert_valid);
  a_triangle_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      tri_rd_en |-> tri_rd_row < tri_row_idx_t'(TriRows));
  a_triangle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) tri_rd_en |-> !active);

endmodule
