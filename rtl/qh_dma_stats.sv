module qh_dma_stats
  import qh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // record control
    input logic start,
    input logic active,

    // beat reads from the captured record
    output stats_beat_t                    rd_beat,
    input  logic        [AxiDataWidth-1:0] rd_data,

    // beats in record order
    output logic                    head_valid,
    output logic [AxiDataWidth-1:0] head_data,
    input  logic                    pop
);

  // one entry per read in flight plus one, so reads keep pace with the bus
  localparam int unsigned Depth = StatsReadLatency + 1;
  localparam int unsigned PointerWidth = $clog2(Depth);
  localparam int unsigned FillWidth = $clog2(Depth + 1);

  logic [StatsReadLatency-1:0] in_flight;
  logic [FillWidth-1:0] count;
  logic [PointerWidth-1:0] write_pointer;
  logic [PointerWidth-1:0] read_pointer;
  logic [Depth-1:0][AxiDataWidth-1:0] entries;
  logic [FillWidth:0] claimed;
  logic issue;
  logic arrive;
  logic take;

  function automatic logic [PointerWidth-1:0] next_pointer(logic [PointerWidth-1:0] pointer);
    return pointer == PointerWidth'(Depth - 1) ? '0 : pointer + 1'b1;
  endfunction

  assign arrive = in_flight[StatsReadLatency-1];
  assign take   = pop && head_valid;

  always_comb begin
    claimed = {1'b0, count};
    for (int i = 0; i < StatsReadLatency; i++) begin
      claimed = claimed + (FillWidth + 1)'(in_flight[i]);
    end
  end

  assign issue = active && !start && rd_beat != stats_beat_t'(StatsBeats) &&
      claimed - (FillWidth + 1)'(take) < (FillWidth + 1)'(Depth);

  // a new record drops whatever the last one left in flight
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_beat <= '0;
      in_flight <= '0;
      count <= '0;
      write_pointer <= '0;
      read_pointer <= '0;
    end else if (start) begin
      rd_beat <= '0;
      in_flight <= '0;
      count <= '0;
      write_pointer <= '0;
      read_pointer <= '0;
    end else begin
      if (issue) begin
        rd_beat <= rd_beat + 1'b1;
      end
      in_flight <= {in_flight[StatsReadLatency-2:0], issue};
      count <= count + FillWidth'(arrive) - FillWidth'(take);
      if (arrive) begin
        write_pointer <= next_pointer(write_pointer);
      end
      if (take) begin
        read_pointer <= next_pointer(read_pointer);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (arrive && !start) begin
      entries[write_pointer] <= rd_data;
    end
  end

  assign head_valid = count != '0;
  assign head_data  = entries[read_pointer];

endmodule
