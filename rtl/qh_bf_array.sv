module qh_bf_array
  import qh_pkg::*;
  import qh_bf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // beat as presented by ingest
    input logic       in_valid,
    input beat_tag_t  in_tag,
    input beat_data_t in_data,

    // weight row return
    input logic        row_valid,
    input weight_row_t row,
    input shift_word_t shift,
    input logic        loaded,

    // beam sums per beat
    output logic                       sum_valid,
    output beat_tag_t                  sum_tag,
    output beat_sum_t   [NumBeams-1:0] sum,
    output shift_word_t                sum_shift
);

  logic [InputsPerBeat-1:0][SampleWidth-1:0] sample_re;
  logic [InputsPerBeat-1:0][SampleTermWidth-1:0] sample_diff;
  logic [InputsPerBeat-1:0][SampleTermWidth-1:0] sample_sum;
  logic [WeightsPerRow-1:0][WeightWidth-1:0] weight_re;
  logic [WeightsPerRow-1:0][WeightWidth-1:0] weight_im;
  logic [WeightsPerRow-1:0][WeightDiffWidth-1:0] weight_diff;
  lane_sum_t [WeightsPerRow-1:0] lane;

  // operand registers
  qh_bf_operand u_operand (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (in_valid),
      .in_tag     (in_tag),
      .in_data    (in_data),
      .row_valid  (row_valid),
      .row        (row),
      .shift      (shift),
      .loaded     (loaded),
      .sample_re  (sample_re),
      .sample_diff(sample_diff),
      .sample_sum (sample_sum),
      .weight_re  (weight_re),
      .weight_im  (weight_im),
      .weight_diff(weight_diff),
      .sum_valid  (sum_valid),
      .sum_tag    (sum_tag),
      .sum_shift  (sum_shift)
  );

  // complex products per lane
  for (genvar n = 0; n < WeightsPerRow; n++) begin : g_lane
    qh_bf_cmac u_cmac (
        .clk        (clk),
        .weight_re  (weight_re[n]),
        .weight_im  (weight_im[n]),
        .weight_diff(weight_diff[n]),
        .sample_re  (sample_re[n%InputsPerBeat]),
        .sample_diff(sample_diff[n%InputsPerBeat]),
        .sample_sum (sample_sum[n%InputsPerBeat]),
        .product    (lane[n])
    );
  end

  // per-beam input sum
  for (genvar b = 0; b < NumBeams; b++) begin : g_beam
    qh_bf_tree u_tree (
        .clk (clk),
        .lane(lane[b*InputsPerBeat+:InputsPerBeat]),
        .sum (sum[b])
    );
  end

endmodule
