module qh_ingest_clip
  import qh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // presented beat
    input logic                      beat_valid,
    input beat_t                     beat_index,
    input logic  [InputsPerBeat-1:0] beat_clip,

    // host access
    input  logic [ SlotWidth-1:0] rd_index,
    output logic [CountWidth-1:0] rd_count,
    input  logic                  clear,
    input  logic [ SlotWidth-1:0] clear_index,

    // statistics record
    input  logic                    stats_capture,
    input  logic [             3:0] stats_pair,
    output logic [2*CountWidth-1:0] stats_data
);

  localparam int unsigned InputWidth = $clog2(NumInputs);
  localparam logic [CountWidth-1:0] CountMax = '1;

  logic [NumInputs-1:0][CountWidth-1:0] count_q;
  logic [NumInputs-1:0] event_in;
  logic [InputsPerBeat-1:0] clip_q;
  beat_t index_q;

  // Clip bits are registered once, as qh_regs does with its events, so a clip
  // and a framing error on one beat reach their counters in the same cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clip_q <= '0;
    end else begin
      clip_q <= beat_valid ? beat_clip : '0;
    end
  end

  always_ff @(posedge clk) begin
    index_q <= beat_index;
  end

  always_comb begin
    for (int b = 0; b < BeatsPerChannel; b++) begin
      for (int j = 0; j < InputsPerBeat; j++) begin
        event_in[b*InputsPerBeat+j] = (index_q == beat_t'(b)) && clip_q[j];
      end
    end
  end

  // saturating counters, an event in the clear cycle leaves 1
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q <= '0;
    end else begin
      for (int i = 0; i < NumInputs; i++) begin
        if (clear && (clear_index == InputWidth'(i))) begin
          count_q[i] <= CountWidth'(event_in[i]);
        end else if (event_in[i] && (count_q[i] != CountMax)) begin
          count_q[i] <= count_q[i] + CountWidth'(1);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_count <= '0;
    end else begin
      rd_count <= count_q[rd_index];
    end
  end

  // copy for the statistics record
  logic [NumInputs-1:0][CountWidth-1:0] count_snapshot;

  always_ff @(posedge clk) begin
    if (stats_capture) begin
      count_snapshot <= count_q;
    end
  end

  assign stats_data = {count_snapshot[{stats_pair, 1'b1}], count_snapshot[{stats_pair, 1'b0}]};

endmodule
