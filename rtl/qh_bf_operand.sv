module qh_bf_operand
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

    // cmac operands
    output logic [InputsPerBeat-1:0][    SampleWidth-1:0] sample_re,
    output logic [InputsPerBeat-1:0][SampleTermWidth-1:0] sample_diff,
    output logic [InputsPerBeat-1:0][SampleTermWidth-1:0] sample_sum,
    output logic [WeightsPerRow-1:0][    WeightWidth-1:0] weight_re,
    output logic [WeightsPerRow-1:0][    WeightWidth-1:0] weight_im,
    output logic [WeightsPerRow-1:0][WeightDiffWidth-1:0] weight_diff,

    // beat tag and shift, aligned with the beam sums
    output logic        sum_valid,
    output beat_tag_t   sum_tag,
    output shift_word_t sum_shift
);

  beat_data_t  data_at_row;
  weight_row_t row_q;
  shift_word_t shift_q;

  // samples wait for their row
  qh_bf_delay #(
      .Width($bits(beat_data_t)),
      .Depth(RowStage)
  ) u_data_delay (
      .clk  (clk),
      .rst_n(rst_n),
      .in   (in_data),
      .out  (data_at_row)
  );

  // an unloaded channel's row is zeroed to keep stale ram contents out of the
  // multipliers
  always_ff @(posedge clk) begin
    if (row_valid) begin
      row_q   <= loaded ? row : '0;
      shift_q <= loaded ? shift : '0;
    end
  end

  // operand pre-adds
  for (genvar j = 0; j < InputsPerBeat; j++) begin : g_sample
    always_ff @(posedge clk) begin
      sample_re[j]   <= data_at_row[j].re;
      sample_diff[j] <= SampleTermWidth'(data_at_row[j].im) - SampleTermWidth'(data_at_row[j].re);
      sample_sum[j]  <= SampleTermWidth'(data_at_row[j].re) + SampleTermWidth'(data_at_row[j].im);
    end
  end

  for (genvar n = 0; n < WeightsPerRow; n++) begin : g_weight
    always_ff @(posedge clk) begin
      weight_re[n]   <= row_q[n].re;
      weight_im[n]   <= row_q[n].im;
      weight_diff[n] <= WeightDiffWidth'(row_q[n].re) - WeightDiffWidth'(row_q[n].im);
    end
  end

  // tag and shift delay
  qh_bf_delay #(
      .Width(1),
      .Depth(ArrayLatency),
      .Resettable(1'b1)
  ) u_valid_delay (
      .clk  (clk),
      .rst_n(rst_n),
      .in   (in_valid),
      .out  (sum_valid)
  );

  qh_bf_delay #(
      .Width($bits(beat_tag_t)),
      .Depth(ArrayLatency)
  ) u_tag_delay (
      .clk  (clk),
      .rst_n(rst_n),
      .in   (in_tag),
      .out  (sum_tag)
  );

  qh_bf_delay #(
      .Width($bits(shift_word_t)),
      .Depth(ArrayLatency - RowStage)
  ) u_shift_delay (
      .clk  (clk),
      .rst_n(rst_n),
      .in   (shift_q),
      .out  (sum_shift)
  );

endmodule
