module qh_wstore_row
  import qh_pkg::*;
#(
    parameter int unsigned Weights = WeightsPerRow / 2
) (
    input logic clk,

    // weight read stage 2
    input logic  s2_valid,
    input beat_t s2_beat,
    input logic  s2_projected,
    input logic  s2_row_staged,

    // row sources
    input weight_t [BeatsPerChannel-1:0][Weights-1:0] quiescent_rdata,
    input weight_t [        Weights-1:0]              projected_rdata,
    input weight_t [BeatsPerChannel-1:0][Weights-1:0] stage_rows,

    // stage 3
    output weight_t [Weights-1:0] row
);

  weight_t [Weights-1:0] s2_row;

  always_comb begin
    if (s2_projected) begin
      s2_row = projected_rdata;
    end else if (s2_row_staged) begin
      s2_row = stage_rows[s2_beat];
    end else begin
      s2_row = quiescent_rdata[s2_beat];
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      row <= s2_row;
    end
  end

endmodule
