module qh_bf_scale
  import qh_pkg::*;
  import qh_bf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic            pair_valid,
    input logic            pair_first,
    input logic            pair_last,
    input beam_acc_t [1:0] pair_sum,
    input shift_t    [1:0] pair_shift,

    output logic      out_valid,
    output out_beat_t out_beat
);

  localparam logic signed [BeamWidth-1:0] BeamMax = {1'b0, {(BeamWidth - 1) {1'b1}}};
  localparam logic signed [BeamWidth-1:0] BeamMin = {1'b1, {(BeamWidth - 1) {1'b0}}};

  // round half up is floor(sum / 2^shift) plus bit shift-1 of the sum, and the
  // saturation test looks at the quotient alone because adding the round bit to
  // 32767, or to anything below -32768, gives the same clamped value
  function automatic logic signed [BeamWidth-1:0] scale(input logic signed [BeamAccWidth-1:0] value,
                                                        input shift_t shift);
    logic signed [BeamAccWidth:0] extended;
    logic signed [BeamAccWidth:0] shifted;
    logic signed [BeamAccWidth-1:0] quotient;
    logic round;
    logic above;
    logic below;
    extended = $signed({value, 1'b0});
    shifted = extended >>> shift;
    quotient = shifted[BeamAccWidth:1];
    round = shifted[0];
    above = !quotient[BeamAccWidth-1] &&
        (|quotient[BeamAccWidth-2:BeamWidth-1] || &quotient[BeamWidth-2:0]);
    below = quotient[BeamAccWidth-1] && !(&quotient[BeamAccWidth-2:BeamWidth-1]);
    if (above) begin
      return BeamMax;
    end else if (below) begin
      return BeamMin;
    end
    return quotient[BeamWidth-1:0] + BeamWidth'(round);
  endfunction

  beam_t [1:0] beams;

  for (genvar h = 0; h < 2; h++) begin : g_half
    assign beams[h].re = scale(pair_sum[h].re, pair_shift[h]);
    assign beams[h].im = scale(pair_sum[h].im, pair_shift[h]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= pair_valid;
    end
  end

  always_ff @(posedge clk) begin
    out_beat.first <= pair_first;
    out_beat.last  <= pair_last;
    out_beat.data  <= beams;
  end

endmodule
