module qh_bf_checker
  import qh_pkg::*;
  import qh_bf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // beat and weight read
    input logic     beat_valid,
    input logic     beat_sos,
    input channel_t beat_channel,
    input beat_t    beat_beat,
    input logic     beat_abort,
    input logic     wread_req,
    input logic     wread_rvalid,

    // pair serializer
    input logic                       channel_done,
    input logic [PairsPerChannel-1:0] ser_valid,

    // hold and admission
    input logic                       in_valid,
    input logic                       in_first,
    input spec_e                      spec_state,
    input spec_e                      spec_current,
    input logic                       take,
    input logic                       hold_valid,
    input logic                       hold_first,
    input logic                       fifo_push,
    input logic                       fifo_push_tlast,
    input logic                       fifo_full,
    input logic                       fifo_pop,
    input logic                       fifo_empty,
    input logic  [FifoCountWidth-1:0] fifo_count,
    input logic                       hold_drop,
    input logic                       open_drop,

    // marker queue
    input logic                           mark_push,
    input out_mark_t                      mark_in,
    input logic                           mark_full,
    input logic                           mark_pop,
    input channel_t                       mark_head_channel,
    input logic                           mark_empty,
    input logic      [MarkCountWidth-1:0] mark_count,

    // beam output
    input logic                        m_axis_tvalid,
    input logic                        m_axis_tready,
    input logic [AxisOutDataWidth-1:0] m_axis_tdata,
    input logic                        m_axis_tlast,
    input logic [AxisOutUserWidth-1:0] m_axis_tuser
);

  localparam int unsigned BeatCountWidth = $clog2(OutBeatsPerSpectrum + 1);

  logic in_spectrum;
  logic [BeatCountWidth-1:0] taken;
  logic [BeatCountWidth-1:0] written;
  logic [BeatCountWidth-1:0] delivered;
  logic [BeatCountWidth:0] committed;
  logic first_drop;
  logic [MarkCountWidth-1:0] ends_stored;

  // beat contract
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_spectrum <= 1'b0;
    end else if (beat_valid && beat_sos) begin
      in_spectrum <= 1'b1;
    end else if (beat_valid && beat_channel == channel_t'(NumChannels - 1) &&
                 beat_beat == beat_t'(BeatsPerChannel - 1)) begin
      in_spectrum <= 1'b0;
    end else if (beat_abort) begin
      in_spectrum <= 1'b0;
    end
  end

  a_abort_alone_or_sos :
  assert property (@(posedge clk) disable iff (!rst_n) beat_abort |-> !beat_valid || beat_sos)
  else $error("qh_bf: abort with a beat other than sos");

  a_sos_ends_spectrum :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid && beat_sos && in_spectrum |-> beat_abort)
  else $error("qh_bf: sos inside a spectrum without an abort");

  a_sos_channel_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid && beat_sos |-> beat_channel == '0 && beat_beat == '0)
  else $error("qh_bf: sos away from channel 0 beat 0");

  // weight read
  a_req_with_beat :
  assert property (@(posedge clk) disable iff (!rst_n) wread_req == beat_valid)
  else $error("qh_bf: weight read not issued with its beat");

  a_rvalid_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      wread_req |-> ##WeightReadLatency wread_rvalid)
  else $error("qh_bf: weight row not returned after WeightReadLatency");

  a_rvalid_requested :
  assert property (@(posedge clk) disable iff (!rst_n) wread_rvalid |-> $past(
      wread_req, WeightReadLatency
  ))
  else $error("qh_bf: weight row returned without a read");

  // no serializer overlap
  a_serializer_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      channel_done |-> ser_valid[PairsPerChannel-1:1] == '0)
  else $error("qh_bf: channel completed while the serializer was busy");

  a_four_pairs :
  assert property (@(posedge clk) disable iff (!rst_n) channel_done |=> ser_valid == '1)
  else $error("qh_bf: channel did not load four pairs");

  // output stage state
  a_admitted_holds :
  assert property (@(posedge clk) disable iff (!rst_n) spec_state == SpecAdmitted |-> hold_valid)
  else $error("qh_bf: admitted spectrum with an empty hold");

  a_pair_in_spectrum :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && !in_first |-> spec_current != SpecIdle)
  else $error("qh_bf: beam pair outside a spectrum");

  // pairs taken since admission
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken <= '0;
    end else if (take) begin
      taken <= in_first ? BeatCountWidth'(1) : taken + 1'b1;
    end
  end

  // admitted spectrum fits
  assign committed = (BeatCountWidth + 1)'(fifo_count) + (BeatCountWidth + 1)'(hold_valid) +
      (BeatCountWidth + 1)'(OutBeatsPerSpectrum) - (BeatCountWidth + 1)'(taken);

  a_admitted_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      spec_state == SpecAdmitted |-> committed <= (BeatCountWidth + 1)'(OutFifoDepth))
  else $error("qh_bf: admitted spectrum can overflow the fifo");

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_push |-> !fifo_full)
  else $error("qh_bf: fifo push while full");

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_pop |-> !fifo_empty)
  else $error("qh_bf: fifo pop while empty");

  // write side framing
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written <= '0;
    end else if (fifo_push) begin
      written <= fifo_push_tlast ? '0 : written + 1'b1;
    end
  end

  a_write_first :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_push |-> hold_first == (written == '0))
  else $error("qh_bf: spectrum written without its first beat or tlast");

  a_write_tlast_channel :
  assert property (@(posedge clk) disable iff (!rst_n)
      fifo_push && fifo_push_tlast |-> &written[PairIndexWidth-1:0])
  else $error("qh_bf: tlast inside a channel");

  a_write_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      fifo_push && written == BeatCountWidth'(OutBeatsPerSpectrum - 1) |-> fifo_push_tlast)
  else $error("qh_bf: spectrum longer than OutBeatsPerSpectrum");

  // marker queue
  always_ff @(posedge clk) begin
    if (fifo_push && hold_first) begin
      first_drop <= hold_drop;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ends_stored <= '0;
    end else begin
      ends_stored <= ends_stored + MarkCountWidth'(fifo_push && fifo_push_tlast) -
          MarkCountWidth'(fifo_pop && m_axis_tlast);
    end
  end

  a_mark_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) mark_push |-> !mark_full)
  else $error("qh_bf: marker queue push while full");

  a_mark_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) mark_pop |-> !mark_empty)
  else $error("qh_bf: marker queue pop while empty");

  a_mark_push :
  assert property (@(posedge clk) disable iff (!rst_n) mark_push == (fifo_push && fifo_push_tlast))
  else $error("qh_bf: marker not pushed with a spectrum terminator");

  a_mark_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      mark_push |-> mark_in.last_channel == written[BeatCountWidth-2:PairIndexWidth] &&
      mark_in.drop == first_drop)
  else $error("qh_bf: marker entry differs from the spectrum written");

  a_open_drop :
  assert property (@(posedge clk) disable iff (!rst_n)
      fifo_push && hold_first |=> open_drop == $past(
      hold_drop
  ))
  else $error("qh_bf: open spectrum drop flag not taken from its first beat");

  a_mark_count :
  assert property (@(posedge clk) disable iff (!rst_n) mark_count == ends_stored)
  else $error("qh_bf: marker queue count differs from the terminators in the fifo");

  a_mark_bound :
  assert property (@(posedge clk) disable iff (!rst_n) mark_count <= MarkCountWidth'(MarkDepth))
  else $error("qh_bf: more spectra in the fifo than the marker queue holds");

  // the head entry belongs to the spectrum being read, and an empty queue
  // leaves the reader inside the spectrum still being written
  a_mark_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !mark_empty |->
      delivered <= {1'b0, mark_head_channel, PairIndexWidth'(PairsPerChannel - 1)})
  else $error("qh_bf: reader past the terminator at the queue head");

  a_mark_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      mark_empty |-> (BeatCountWidth + 1)'(fifo_count) ==
      (BeatCountWidth + 1)'(written) - (BeatCountWidth + 1)'(delivered))
  else $error("qh_bf: fifo holds beats of a closed spectrum with the marker queue empty");

  a_mark_pop :
  assert property (@(posedge clk) disable iff (!rst_n) mark_pop == (fifo_pop && m_axis_tlast))
  else $error("qh_bf: marker not popped with the terminator");

  c_mark_full :
  cover property (@(posedge clk) disable iff (!rst_n) mark_full);

  // beam output
  a_axis_reset :
  assert property (@(posedge clk) !rst_n |-> !m_axis_tvalid)
  else $error("qh_bf: tvalid in reset");

  a_axis_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tlast
  ) && $stable(
      m_axis_tuser
  ))
  else $error("qh_bf: m_axis beat changed before it was accepted");

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      delivered <= '0;
    end else if (m_axis_tvalid && m_axis_tready) begin
      delivered <= m_axis_tlast ? '0 : delivered + 1'b1;
    end
  end

  a_axis_drop_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && m_axis_tuser[UserDrop] |-> delivered == '0)
  else $error("qh_bf: drop flag after the first beat");

  a_axis_error_tlast :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && m_axis_tuser[UserError] |-> m_axis_tlast)
  else $error("qh_bf: error flag without tlast");

  a_axis_tlast_channel :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && m_axis_tlast |-> &delivered[PairIndexWidth-1:0])
  else $error("qh_bf: tlast inside a channel");

  a_axis_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && m_axis_tlast && !m_axis_tuser[UserError] |->
      delivered == BeatCountWidth'(OutBeatsPerSpectrum - 1))
  else $error("qh_bf: tlast without error before the spectrum end");

  a_axis_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && delivered == BeatCountWidth'(OutBeatsPerSpectrum - 1) |-> m_axis_tlast)
  else $error("qh_bf: spectrum longer than OutBeatsPerSpectrum");

endmodule
