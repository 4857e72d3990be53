module qh_bf_acc
  import qh_pkg::*;
  import qh_bf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // beam sums of one beat
    input logic                       sum_valid,
    input beat_tag_t                  sum_tag,
    input beat_sum_t   [NumBeams-1:0] sum,
    input shift_word_t                sum_shift,

    // channel sums by beam pair
    output logic            pair_valid,
    output logic            pair_first,
    output logic            pair_last,
    output beam_acc_t [1:0] pair_sum,
    output shift_t    [1:0] pair_shift
);

  beam_acc_t [NumBeams-1:0] acc;
  beam_acc_t [NumBeams-1:0] acc_next;
  logic channel_done;

  beam_acc_t [NumBeams-1:0] ser_sum;
  shift_word_t ser_shift;
  logic [PairsPerChannel-1:0] ser_valid;
  logic [PairsPerChannel-1:0] ser_first;
  logic [PairsPerChannel-1:0] ser_last;

  // four-beat accumulation
  for (genvar b = 0; b < NumBeams; b++) begin : g_acc
    always_comb begin
      if (sum_tag.beat == '0) begin
        acc_next[b].re = BeamAccWidth'(sum[b].re);
        acc_next[b].im = BeamAccWidth'(sum[b].im);
      end else begin
        acc_next[b].re = acc[b].re + BeamAccWidth'(sum[b].re);
        acc_next[b].im = acc[b].im + BeamAccWidth'(sum[b].im);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sum_valid) begin
      acc <= acc_next;
    end
  end

  assign channel_done = sum_valid && sum_tag.beat == beat_t'(BeatsPerChannel - 1);

  // serializer with beat 3 shift
  always_ff @(posedge clk) begin
    if (channel_done) begin
      ser_sum   <= acc_next;
      ser_shift <= sum_shift;
    end else begin
      for (int unsigned b = 0; b + 2 < NumBeams; b++) begin
        ser_sum[b] <= ser_sum[b+2];
      end
      for (int unsigned b = 0; b + 2 < NumBeams; b++) begin
        ser_shift[b] <= ser_shift[b+2];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ser_valid <= '0;
      ser_first <= '0;
      ser_last  <= '0;
    end else if (channel_done) begin
      ser_valid <= '1;
      ser_first <= PairsPerChannel'(sum_tag.first);
      ser_last  <= {sum_tag.last, (PairsPerChannel - 1)'(0)};
    end else begin
      ser_valid <= ser_valid >> 1;
      ser_first <= ser_first >> 1;
      ser_last  <= ser_last >> 1;
    end
  end

  assign pair_valid = ser_valid[0];
  assign pair_first = ser_first[0];
  assign pair_last  = ser_last[0];
  assign pair_sum   = ser_sum[1:0];
  assign pair_shift = ser_shift[1:0];

endmodule
