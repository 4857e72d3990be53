module qh_fifo_formal #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 4,
    parameter int unsigned CheckWidth = Width
) (
    input logic             clk,
    input logic             rst_n,
    input logic             push,
    input logic [Width-1:0] wdata,
    input logic             pop,
    input logic             tag
);

  localparam int unsigned CountWidth = $clog2(Depth + 1);

  typedef enum logic [1:0] {
    TrackIdle,
    TrackHeld,
    TrackDone
  } track_e;

  logic full;
  logic empty;
  logic [Width-1:0] rdata;
  logic [CountWidth-1:0] count;

  qh_fifo #(
      .Width(Width),
      .Depth(Depth)
  ) u_fifo (
      .clk  (clk),
      .rst_n(rst_n),
      .push (push),
      .wdata(wdata),
      .full (full),
      .pop  (pop),
      .rdata(rdata),
      .empty(empty),
      .count(count)
  );

  // reset in the first cycle
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb if (!started) assume (!rst_n);

  // reference occupancy
  logic accept_push;
  logic accept_pop;
  logic [CountWidth-1:0] expected_count;
  assign accept_push = push && !full;
  assign accept_pop  = pop && !empty;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected_count <= '0;
    end else begin
      expected_count <= expected_count + CountWidth'(accept_push) - CountWidth'(accept_pop);
    end
  end

  // one tagged entry and the number of entries ahead of it
  track_e track;
  logic [Width-1:0] tracked;
  logic [CountWidth-1:0] ahead;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      track <= TrackIdle;
      ahead <= '0;
    end else begin
      if (track == TrackIdle && accept_push && tag) begin
        track   <= TrackHeld;
        tracked <= wdata;
        ahead   <= count - CountWidth'(accept_pop);
      end
      if (track == TrackHeld && accept_pop) begin
        if (ahead == '0) begin
          track <= TrackDone;
        end else begin
          ahead <= ahead - 1'b1;
        end
      end
    end
  end

  // occupancy, no overflow or underflow
  always_comb begin
    if (started && rst_n) begin
      a_count : assert (count == expected_count);
      a_count_range : assert (count <= CountWidth'(Depth));
      a_full : assert (full == (count == CountWidth'(Depth)));
      a_empty : assert (empty == (count == '0));
    end
  end

  // the tagged entry leaves after exactly the entries ahead of it, unchanged
  always_comb begin
    if (started && rst_n && track == TrackHeld) begin
      a_tag_inside : assert (ahead < count);
      if (accept_pop && ahead == '0) begin
        a_tag_data : assert (rdata[CheckWidth-1:0] == tracked[CheckWidth-1:0]);
      end
    end
  end

  // the tagged entry can reach the head of a full fifo
  always_comb begin
    if (started && rst_n) begin
      c_full_pop : cover (track == TrackHeld && full && accept_pop && ahead == '0);
    end
  end

endmodule
