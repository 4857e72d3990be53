module qh_bf_frame
  import qh_pkg::*;
  import qh_bf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // beat framing from ingest
    input logic     beat_valid,
    input logic     beat_sos,
    input channel_t beat_channel,
    input beat_t    beat_beat,
    input logic     beat_abort,

    // array tag and abort at the hold
    output beat_tag_t in_tag,
    output logic      abort_at_out
);

  logic in_spectrum;
  logic abort_hit;

  assign in_tag.beat = beat_beat;
  assign in_tag.first = beat_channel == '0;
  assign in_tag.last = beat_channel == channel_t'(NumChannels - 1);

  // an abort counts only inside a spectrum and applies ahead of a beat
  // presented in the same cycle
  assign abort_hit = beat_abort && in_spectrum;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_spectrum <= 1'b0;
    end else if (beat_valid && beat_sos) begin
      in_spectrum <= 1'b1;
    end else if (beat_valid && in_tag.last && beat_beat == beat_t'(BeatsPerChannel - 1)) begin
      in_spectrum <= 1'b0;
    end else if (beat_abort) begin
      in_spectrum <= 1'b0;
    end
  end

  // the abort reaches the hold after the last beam pair of every channel
  // completed before it, and with the first pair of the next one
  qh_bf_delay #(
      .Width(1),
      .Depth(AbortDelay),
      .Resettable(1'b1)
  ) u_abort_delay (
      .clk  (clk),
      .rst_n(rst_n),
      .in   (abort_hit),
      .out  (abort_at_out)
  );

endmodule
