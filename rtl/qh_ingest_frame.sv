module qh_ingest_frame
  import qh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // accepted input beat
    input logic       in_valid,
    input beat_data_t in_data,
    input logic       in_sos,
    input channel_t   in_channel,

    // decisions in the cycle of acceptance
    output logic     boundary,
    output logic     present,
    output logic     last,
    output logic     discard,
    output channel_t expect_channel,

    // presented beat, one cycle after acceptance
    output logic                           beat_valid,
    output beat_data_t                     beat_data,
    output channel_t                       beat_channel,
    output beat_t                          beat_index,
    output logic                           beat_sos,
    output logic                           beat_abort,
    output logic       [InputsPerBeat-1:0] beat_clip,

    // framing errors
    output logic       frame_err,
    output frame_err_e frame_err_kind
);

  localparam int unsigned PosWidth = $clog2(BeatsPerSpectrum);
  localparam logic [PosWidth-1:0] LastPos = PosWidth'(BeatsPerSpectrum - 1);
  localparam logic signed [SampleWidth-1:0] SampleMax = {1'b0, {(SampleWidth - 1) {1'b1}}};
  localparam logic signed [SampleWidth-1:0] SampleMin = {1'b1, {(SampleWidth - 1) {1'b0}}};

  typedef struct packed {
    channel_t channel;
    beat_t    beat;
  } pos_t;

  logic sync_q;
  pos_t pos_q;

  logic spectrum_done;
  logic sos_zero;
  logic channel_match;
  logic early_sos;
  logic missing_sos;
  logic channel_err;
  logic good;
  logic abort;
  frame_err_e err_kind;
  logic [InputsPerBeat-1:0] clip;

  // position checks
  assign spectrum_done = sync_q && (pos_q == '0);
  assign sos_zero = in_sos && (in_channel == '0);
  assign channel_match = in_channel == pos_q.channel;
  assign expect_channel = pos_q.channel;

  always_comb begin
    early_sos = 1'b0;
    missing_sos = 1'b0;
    channel_err = 1'b0;
    good = 1'b0;
    if (in_valid && sync_q) begin
      if (spectrum_done) begin
        missing_sos = !in_sos;
        channel_err = in_sos && !sos_zero;
      end else begin
        early_sos = sos_zero;
        channel_err = in_sos ? !sos_zero : !channel_match;
        good = !in_sos && channel_match;
      end
    end
  end

  // an early sos is itself a well-framed sos
  assign boundary = in_valid && sos_zero;
  assign present = boundary || good;
  assign last = good && (pos_q == LastPos);
  assign discard = missing_sos || channel_err;
  assign abort = sync_q && !spectrum_done && (early_sos || channel_err);

  always_comb begin
    err_kind = FrameErrNone;
    if (early_sos) begin
      err_kind = FrameErrEarlySos;
    end else if (missing_sos) begin
      err_kind = FrameErrMissingSos;
    end else if (channel_err) begin
      err_kind = FrameErrChannel;
    end
  end

  // expected position
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sync_q <= 1'b0;
      pos_q  <= '0;
    end else if (boundary) begin
      sync_q <= 1'b1;
      pos_q  <= pos_t'(1);
    end else if (discard) begin
      sync_q <= 1'b0;
      pos_q  <= '0;
    end else if (good) begin
      pos_q <= pos_q + pos_t'(1);
    end
  end

  // full-scale samples
  always_comb begin
    for (int j = 0; j < InputsPerBeat; j++) begin
      clip[j] = (in_data[j].re == SampleMax) || (in_data[j].re == SampleMin) ||
          (in_data[j].im == SampleMax) || (in_data[j].im == SampleMin);
    end
  end

  // presentation stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_valid     <= 1'b0;
      beat_sos       <= 1'b0;
      beat_abort     <= 1'b0;
      beat_clip      <= '0;
      frame_err      <= 1'b0;
      frame_err_kind <= FrameErrNone;
    end else begin
      beat_valid     <= present;
      beat_sos       <= boundary;
      beat_abort     <= abort;
      beat_clip      <= present ? clip : '0;
      frame_err      <= err_kind != FrameErrNone;
      frame_err_kind <= err_kind;
    end
  end

  always_ff @(posedge clk) begin
    if (present) begin
      beat_data    <= in_data;
      beat_channel <= in_channel;
      beat_index   <= boundary ? '0 : pos_q.beat;
    end
  end

endmodule
