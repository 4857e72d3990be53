module qh_bf
  import qh_pkg::*;
  import qh_bf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    qh_beat_if.sink       beat,
    qh_wread_if.requester wread,

    output logic                        m_axis_tvalid,
    input  logic                        m_axis_tready,
    output logic [AxisOutDataWidth-1:0] m_axis_tdata,
    output logic                        m_axis_tlast,
    output logic [AxisOutUserWidth-1:0] m_axis_tuser,

    qh_bf_csr_if.bf csr
);

  beat_tag_t in_tag;
  logic abort_at_out;

  logic sum_valid;
  beat_tag_t sum_tag;
  beat_sum_t [NumBeams-1:0] sum;
  shift_word_t sum_shift;

  logic pair_valid;
  logic pair_first;
  logic pair_last;
  beam_acc_t [1:0] pair_sum;
  shift_t [1:0] pair_shift;

  logic out_valid;
  out_beat_t out_beat;

  // weight read with the beat
  assign wread.req = beat.valid;
  assign wread.channel = beat.channel;
  assign wread.beat = beat.beat;
  assign wread.sos = beat.sos;
  assign wread.slot_hit = beat.slot_hit;
  assign wread.slot = beat.slot;

  // beat tag and abort
  qh_bf_frame u_frame (
      .clk         (clk),
      .rst_n       (rst_n),
      .beat_valid  (beat.valid),
      .beat_sos    (beat.sos),
      .beat_channel(beat.channel),
      .beat_beat   (beat.beat),
      .beat_abort  (beat.abort),
      .in_tag      (in_tag),
      .abort_at_out(abort_at_out)
  );

  qh_bf_array u_array (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (beat.valid),
      .in_tag   (in_tag),
      .in_data  (beat.data),
      .row_valid(wread.rvalid),
      .row      (wread.row),
      .shift    (wread.shift),
      .loaded   (wread.loaded),
      .sum_valid(sum_valid),
      .sum_tag  (sum_tag),
      .sum      (sum),
      .sum_shift(sum_shift)
  );

  qh_bf_acc u_acc (
      .clk       (clk),
      .rst_n     (rst_n),
      .sum_valid (sum_valid),
      .sum_tag   (sum_tag),
      .sum       (sum),
      .sum_shift (sum_shift),
      .pair_valid(pair_valid),
      .pair_first(pair_first),
      .pair_last (pair_last),
      .pair_sum  (pair_sum),
      .pair_shift(pair_shift)
  );

  qh_bf_scale u_scale (
      .clk       (clk),
      .rst_n     (rst_n),
      .pair_valid(pair_valid),
      .pair_first(pair_first),
      .pair_last (pair_last),
      .pair_sum  (pair_sum),
      .pair_shift(pair_shift),
      .out_valid (out_valid),
      .out_beat  (out_beat)
  );

  qh_bf_out u_out (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (out_valid),
      .in_beat      (out_beat),
      .abort        (abort_at_out),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tuser (m_axis_tuser),
      .csr          (csr)
  );

endmodule
