module qh_mvu_tri
  import qh_pkg::*;
  import qh_mvu_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        start,
    input  logic                        pop,
    output logic                        ready,
    output tri_entry_t   [NumLanes-1:0] entry,
    output logic                        rd_en,
    output tri_row_idx_t                rd_row,
    input  tri_row_t                    rd_data,
    output logic                        busy
);

  localparam int unsigned CreditWidth = $clog2(EntryFifoDepth + 1);
  localparam int unsigned FillWidth = $clog2(EntryFifoDepth + 1);

  typedef logic [TriIndexWidth-1:0] tri_index_t;
  typedef logic [NumInputs-1:0][TriIndexWidth-1:0] base_table_t;

  // row start index table
  function automatic base_table_t base_table();
    base_table_t table_value;
    for (int unsigned i = 0; i < NumInputs; i++) begin
      table_value[i] = TriIndexWidth'(tri_index(i, i));
    end
    return table_value;
  endfunction

  localparam base_table_t RowBase = base_table();

  // per-read lane and conjugation
  typedef struct packed {
    logic valid;
    logic lane;
    logic conj;
    logic [TriLaneWidth-1:0] sel;
  } read_tag_t;

  logic active_q;
  logic [VecElemWidth-1:0] row_q;
  logic [PairWidth-1:0] pair_q;
  logic lane_q;
  logic [NumLanes-1:0][CreditWidth-1:0] credit_q;
  read_tag_t [TriReadLatency:0] tag_q;
  tri_row_idx_t rd_row_q;
  logic address_valid_q;
  logic address_lane_q;
  logic address_below_q;
  logic [VecElemWidth-1:0] address_low_q;
  logic [VecElemWidth-1:0] address_span_q;
  logic push_q;
  logic push_lane_q;
  tri_entry_t push_entry_q;

  logic [VecElemWidth-1:0] column;
  logic below;
  logic [VecElemWidth-1:0] low;
  logic [VecElemWidth-1:0] span;
  tri_index_t index;
  logic can_read;
  logic last_read;
  logic [NumLanes-1:0] fifo_empty;
  // verilator lint_off UNUSEDSIGNAL
  // the credit counters already bound the fill
  logic [NumLanes-1:0] fifo_full;
  logic [NumLanes-1:0][FillWidth-1:0] fifo_count;
  // verilator lint_on UNUSEDSIGNAL
  logic [NumLanes-1:0][$bits(tri_entry_t)-1:0] fifo_rdata;

  // entry (row, column), taken from (column, row) and conjugated below the diagonal
  assign column = {pair_q, lane_q};
  assign below = column < row_q;
  assign low = below ? column : row_q;
  assign span = below ? row_q - column : column - row_q;

  // registered entry index
  assign index = RowBase[address_low_q] + tri_index_t'(address_span_q);

  assign can_read = active_q && credit_q[lane_q] != CreditWidth'(EntryFifoDepth);
  assign last_read = row_q == VecElemWidth'(NumInputs - 1) && pair_q == PairWidth'(ElemPairs - 1) && lane_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      row_q    <= '0;
      pair_q   <= '0;
      lane_q   <= 1'b0;
      credit_q <= '0;
      tag_q    <= '0;
      address_valid_q <= 1'b0;
    end else begin
      if (start) begin
        active_q <= 1'b1;
        row_q    <= '0;
        pair_q   <= '0;
        lane_q   <= 1'b0;
      end else if (can_read) begin
        lane_q <= !lane_q;
        if (lane_q) begin
          pair_q <= pair_q + 1'b1;
          if (pair_q == PairWidth'(ElemPairs - 1)) begin
            row_q <= row_q + 1'b1;
          end
        end
        if (last_read) begin
          active_q <= 1'b0;
        end
      end

      for (int lane = 0; lane < NumLanes; lane++) begin
        credit_q[lane] <= credit_q[lane] + CreditWidth'(can_read && lane_q == 1'(lane)) - CreditWidth'(pop);
      end

      address_valid_q <= can_read;
      tag_q[0].valid <= address_valid_q;
      tag_q[0].lane <= address_lane_q;
      tag_q[0].conj <= address_below_q;
      tag_q[0].sel <= index[TriLaneWidth-1:0];
      for (int s = 1; s <= TriReadLatency; s++) begin
        tag_q[s] <= tag_q[s-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (can_read) begin
      address_lane_q  <= lane_q;
      address_below_q <= below;
      address_low_q   <= low;
      address_span_q  <= span;
    end
    if (address_valid_q) begin
      rd_row_q <= index[TriIndexWidth-1:TriLaneWidth];
    end
  end

  assign rd_en  = tag_q[0].valid && rst_n;
  assign rd_row = rd_row_q;

  // lane select, then queue
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      push_q <= 1'b0;
    end else begin
      push_q <= tag_q[TriReadLatency].valid;
    end
  end

  always_ff @(posedge clk) begin
    if (tag_q[TriReadLatency].valid) begin
      push_lane_q        <= tag_q[TriReadLatency].lane;
      push_entry_q.conj  <= tag_q[TriReadLatency].conj;
      push_entry_q.value <= rd_data[tag_q[TriReadLatency].sel];
    end
  end

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_fifo
    qh_fifo #(
        .Width($bits(tri_entry_t)),
        .Depth(EntryFifoDepth)
    ) u_fifo (
        .clk  (clk),
        .rst_n(rst_n),
        .push (push_q && push_lane_q == 1'(lane)),
        .wdata(push_entry_q),
        .full (fifo_full[lane]),
        .pop  (pop),
        .rdata(fifo_rdata[lane]),
        .empty(fifo_empty[lane]),
        .count(fifo_count[lane])
    );
    assign entry[lane] = fifo_rdata[lane];
  end

  assign ready = !(|fifo_empty);
  assign busy  = active_q || address_valid_q || |credit_q;

endmodule
