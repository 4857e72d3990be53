module qh_ingest_checker
  import qh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // input port
    input logic s_axis_tready,

    // presented beats
    input logic     beat_valid,
    input channel_t beat_channel,
    input beat_t    beat_index,
    input logic     beat_sos,
    input logic     beat_slot_hit,
    input slot_t    beat_slot,
    input logic     beat_abort,

    // active table
    input logic     [NumSlots-1:0] mapped,
    input channel_t [NumSlots-1:0] channel,
    input gen_t     [NumSlots-1:0] gen,
    input logic     [NumSlots-1:0] remap,

    // boundaries and hand-over
    input logic mark_boundary,
    input logic mark_handover,
    input logic csr_boundary,
    input logic snap_handover,
    input logic snap_half,
    input logic snap_busy,
    input logic snap_rd_en,
    input logic acm_overrun,

    // framing and table events
    input logic       frame_err,
    input frame_err_e frame_err_kind,
    input beat_t      expect_beat,
    input logic       tbl_wr,
    input logic       tbl_reject,
    input logic       tbl_pending,

    // capture writes
    input logic capture_write,
    input logic capture_half,
    input logic capture_begin,

    // blank decisions and the tags of both halves
    input logic       blank_capture,
    input logic       blank_capture_half,
    input logic       decision,
    input logic       decision_half,
    input slot_t      decision_slot,
    input logic       decision_blanked,
    input snap_tags_t half_tags         [2],

    // clip counters
    input logic [NumInputs-1:0][CountWidth-1:0] clip_count,
    input logic                                 clip_clear,
    input logic [SlotWidth-1:0]                 clip_clear_index
);

  localparam int unsigned PosWidth = $clog2(BeatsPerSpectrum);
  localparam logic [PosWidth-1:0] LastPos = PosWidth'(BeatsPerSpectrum - 1);
  localparam logic [CountWidth-1:0] CountMax = '1;
  localparam int unsigned NumHalves = 2;
  localparam beat_t LastBeat = beat_t'(BeatsPerChannel - 1);
  localparam int unsigned DecisionLatency = 6;
  localparam int unsigned AcmTagRead = 8;
  localparam int unsigned SinceWidth = $clog2(AcmTagRead + 1);

  typedef struct packed {
    logic  awaiting;
    logic  half;
    slot_t slot;
  } capture_entry_t;

  logic in_spectrum_q;
  logic [PosWidth-1:0] next_pos_q;
  logic [PosWidth-1:0] beat_pos;
  logic held_q;
  logic last_half_q;
  logic seen_handover_q;
  logic duplicate;
  logic lookup_ok;

  logic past_valid_q;
  logic busy_q;
  logic pending_q;
  logic tbl_wr_q;
  logic [NumSlots-1:0] mapped_q;
  channel_t [NumSlots-1:0] channel_q;
  gen_t [NumSlots-1:0] gen_q;
  logic [NumInputs-1:0][CountWidth-1:0] clip_count_q;
  logic [NumInputs-1:0] clip_cleared;
  logic [NumInputs-1:0] clip_cleared_q;
  beat_t expect_beat_q;

  capture_entry_t [DecisionLatency-1:0] captured_q;
  logic [DecisionLatency-1:0] slot_awaiting;
  logic [DecisionLatency-1:0] half_awaiting;
  logic [DecisionLatency-1:0] answered;
  logic [SinceWidth-1:0] since_handover_q;
  logic shown_q;
  logic shown_half_q;
  slot_t shown_slot_q;
  logic shown_blanked_q;

  // expected order of presented beats
  assign beat_pos = {beat_channel, beat_index};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_spectrum_q <= 1'b0;
      next_pos_q    <= '0;
    end else if (beat_valid) begin
      in_spectrum_q <= beat_pos != LastPos;
      next_pos_q    <= beat_pos + PosWidth'(1);
    end else if (beat_abort) begin
      in_spectrum_q <= 1'b0;
    end
  end

  // acm hold and hand-over order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q          <= 1'b0;
      last_half_q     <= 1'b0;
      seen_handover_q <= 1'b0;
    end else begin
      held_q <= snap_handover;
      if (snap_handover) begin
        last_half_q     <= snap_half;
        seen_handover_q <= 1'b1;
      end
    end
  end

  // captured snapshots awaiting a decision
  // Entry k holds the capture of k + 1 cycles ago. A decision answers the oldest
  // entry of its half and slot, and an entry older than the decision latency
  // leaves unanswered, as it does while blanking is disabled.
  always_comb begin
    answered = '0;
    for (int k = 0; k < DecisionLatency; k++) begin
      slot_awaiting[k] = captured_q[k].awaiting && (captured_q[k].slot == decision_slot);
      half_awaiting[k] = slot_awaiting[k] && (captured_q[k].half == decision_half);
    end
    for (int k = DecisionLatency - 1; k >= 0; k--) begin
      if (decision && half_awaiting[k] && (answered == '0)) begin
        answered[k] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      captured_q <= '0;
    end else begin
      captured_q[0] <= capture_entry_t'{
          awaiting: blank_capture,
          half: blank_capture_half,
          slot: beat_slot
      };
      for (int k = 1; k < DecisionLatency; k++) begin
        captured_q[k] <= captured_q[k-1];
        if (answered[k-1]) begin
          captured_q[k].awaiting <= 1'b0;
        end
      end
    end
  end

  // decision shown in the next cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_handover_q <= '0;
      shown_q <= 1'b0;
    end else begin
      if (snap_handover) begin
        since_handover_q <= SinceWidth'(1);
      end else if (since_handover_q != SinceWidth'(AcmTagRead)) begin
        since_handover_q <= since_handover_q + SinceWidth'(1);
      end
      shown_q <= decision && half_tags[decision_half][decision_slot].valid &&
          !(capture_begin && (capture_half == decision_half));
    end
  end

  always_ff @(posedge clk) begin
    shown_half_q    <= decision_half;
    shown_slot_q    <= decision_slot;
    shown_blanked_q <= decision_blanked;
  end

  // previous cycle
  always_comb begin
    for (int i = 0; i < NumInputs; i++) begin
      clip_cleared[i] = clip_clear && (clip_clear_index == SlotWidth'(i));
    end
  end

  always_ff @(posedge clk) begin
    past_valid_q   <= rst_n;
    busy_q         <= snap_busy;
    pending_q      <= tbl_pending;
    tbl_wr_q       <= tbl_wr;
    mapped_q       <= mapped;
    channel_q      <= channel;
    gen_q          <= gen;
    clip_count_q   <= clip_count;
    clip_cleared_q <= clip_cleared;
    expect_beat_q  <= expect_beat;
  end

  // table consistency
  always_comb begin
    duplicate = 1'b0;
    for (int a = 0; a < NumSlots; a++) begin
      for (int b = a + 1; b < NumSlots; b++) begin
        if (mapped[a] && mapped[b] && (channel[a] == channel[b])) begin
          duplicate = 1'b1;
        end
      end
    end
  end

  always_comb begin
    lookup_ok = 1'b1;
    if (beat_slot_hit) begin
      lookup_ok = mapped[beat_slot] && (channel[beat_slot] == beat_channel);
    end else begin
      for (int s = 0; s < NumSlots; s++) begin
        if (mapped[s] && (channel[s] == beat_channel)) begin
          lookup_ok = 1'b0;
        end
      end
    end
  end

  // reset and input port
  a_ready_is_reset :
  assert property (@(posedge clk) s_axis_tready == rst_n);

  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |->
      !beat_valid && !beat_abort && !mark_boundary && !mark_handover && !snap_handover &&
      !acm_overrun && !frame_err && !tbl_reject && (remap == '0) && !blank_capture);

  // beat order
  a_sos_position :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid && beat_sos |-> (beat_channel == '0) && (beat_index == '0));

  a_beat_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid && !beat_sos |-> in_spectrum_q && (beat_pos == next_pos_q));

  a_abort_alone :
  assert property (@(posedge clk) disable iff (!rst_n) beat_abort |-> !beat_valid || beat_sos);

  a_abort_in_spectrum :
  assert property (@(posedge clk) disable iff (!rst_n) beat_abort |-> in_spectrum_q);

  a_abort_is_error :
  assert property (@(posedge clk) disable iff (!rst_n) beat_abort |-> frame_err);

  // framing errors
  a_error_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_err |-> frame_err_kind != FrameErrNone);

  a_early_sos :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_err && (frame_err_kind == FrameErrEarlySos) |-> beat_valid && beat_sos && beat_abort);

  a_other_error_no_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_err && (frame_err_kind != FrameErrEarlySos) |-> !beat_valid);

  // boundary alignment
  a_boundary_is_sos :
  assert property (@(posedge clk) disable iff (!rst_n) mark_boundary == (beat_valid && beat_sos));

  a_boundary_csr :
  assert property (@(posedge clk) disable iff (!rst_n) csr_boundary == mark_boundary);

  a_remap_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) (remap != '0) |-> mark_boundary);

  a_pending_until_boundary :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_valid_q && pending_q && !tbl_pending |-> mark_boundary);

  a_reject_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_reject |-> tbl_wr_q);

  // slot table
  a_one_channel_per_slot :
  assert property (@(posedge clk) disable iff (!rst_n) !duplicate);

  a_lookup_matches_table :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid |-> lookup_ok);

  for (genvar s = 0; s < NumSlots; s++) begin : g_slot
    a_unmapped_channel_zero :
    assert property (@(posedge clk) disable iff (!rst_n) !mapped[s] |-> channel[s] == '0);

    a_gen_steps_on_remap :
    assert property (@(posedge clk) disable iff (!rst_n)
        past_valid_q && remap[s] |-> gen[s] == gen_q[s] + gen_t'(1));

    a_gen_holds :
    assert property (@(posedge clk) disable iff (!rst_n)
        past_valid_q && !remap[s] |-> gen[s] == gen_q[s]);

    a_map_changes_on_remap :
    assert property (@(posedge clk) disable iff (!rst_n)
        past_valid_q && !remap[s] |-> (mapped[s] == mapped_q[s]) && (channel[s] == channel_q[s]));
  end

  // hand-over
  a_handover_pair :
  assert property (@(posedge clk) disable iff (!rst_n) snap_handover == mark_handover);

  a_handover_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) snap_handover |-> mark_boundary);

  a_handover_when_free :
  assert property (@(posedge clk) disable iff (!rst_n) snap_handover |-> !busy_q);

  a_halves_alternate :
  assert property (@(posedge clk) disable iff (!rst_n)
      snap_handover && seen_handover_q |-> snap_half != last_half_q);

  a_overrun_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) acm_overrun |-> mark_boundary);

  a_overrun_or_handover :
  assert property (@(posedge clk) disable iff (!rst_n) !(acm_overrun && snap_handover));

  // acm half is never written
  a_held_half_untouched :
  assert property (@(posedge clk) disable iff (!rst_n)
      capture_write && (capture_half == snap_half) |-> !snap_busy && !snap_handover && !held_q);

  a_read_while_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      snap_rd_en |-> snap_busy || snap_handover || held_q);

  // blank capture and decisions
  a_capture_at_beat3 :
  assert property (@(posedge clk) disable iff (!rst_n)
      blank_capture |-> beat_valid && (beat_index == LastBeat) && beat_slot_hit);

  a_capture_is_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      blank_capture == (capture_write && (beat_index == LastBeat)));

  a_capture_half :
  assert property (@(posedge clk) disable iff (!rst_n)
      blank_capture |-> blank_capture_half == capture_half);

  a_capture_sets_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      captured_q[0].awaiting |-> half_tags[captured_q[0].half][captured_q[0].slot].valid);

  a_decision_awaited :
  assert property (@(posedge clk) disable iff (!rst_n) decision |-> slot_awaiting != '0);

  a_decision_own_half :
  assert property (@(posedge clk) disable iff (!rst_n) decision |-> half_awaiting != '0);

  a_decision_before_acm_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      decision && seen_handover_q && !snap_handover && (decision_half == snap_half) |->
      since_handover_q < SinceWidth'(AcmTagRead));

  a_decision_shown :
  assert property (@(posedge clk) disable iff (!rst_n)
      shown_q |-> half_tags[shown_half_q][shown_slot_q].blanked == shown_blanked_q);

  for (genvar h = 0; h < NumHalves; h++) begin : g_half
    for (genvar s = 0; s < NumSlots; s++) begin : g_slot
      a_blanked_only_valid :
      assert property (@(posedge clk) disable iff (!rst_n)
          half_tags[h][s].blanked |-> half_tags[h][s].valid);
    end
  end

  // clip counters
  for (genvar i = 0; i < NumInputs; i++) begin : g_clip
    a_clip_steps_by_one :
    assert property (@(posedge clk) disable iff (!rst_n)
        past_valid_q && !clip_cleared_q[i] |->
        (clip_count[i] == clip_count_q[i]) || (clip_count[i] == clip_count_q[i] + CountWidth'(1)));

    a_clip_saturates :
    assert property (@(posedge clk) disable iff (!rst_n)
        past_valid_q && !clip_cleared_q[i] && (clip_count_q[i] == CountMax) |->
        clip_count[i] == CountMax);

    a_clip_clear :
    assert property (@(posedge clk) disable iff (!rst_n)
        past_valid_q && clip_cleared_q[i] |-> clip_count[i] <= CountWidth'(1));
  end

  // framing error kind by the beat position expected when it was found
  c_frame_early_sos_beat0 :
  cover property (@(posedge clk) disable iff (!rst_n)
      frame_err && frame_err_kind == FrameErrEarlySos && expect_beat_q == beat_t'(0));
  c_frame_early_sos_beat1 :
  cover property (@(posedge clk) disable iff (!rst_n)
      frame_err && frame_err_kind == FrameErrEarlySos && expect_beat_q == beat_t'(1));
  c_frame_early_sos_beat2 :
  cover property (@(posedge clk) disable iff (!rst_n)
      frame_err && frame_err_kind == FrameErrEarlySos && expect_beat_q == beat_t'(2));
  c_frame_early_sos_beat3 :
  cover property (@(posedge clk) disable iff (!rst_n)
      frame_err && frame_err_kind == FrameErrEarlySos && expect_beat_q == beat_t'(3));
  c_frame_missing_sos_beat0 :
  cover property (@(posedge clk) disable iff (!rst_n)
      frame_err && frame_err_kind == FrameErrMissingSos && expect_beat_q == beat_t'(0));
  c_frame_missing_sos_beat1 :
  cover property (@(posedge clk) disable iff (!rst_n)
      frame_err && frame_err_kind == FrameErrMissingSos && expect_beat_q == beat_t'(1));
  c_frame_missing_sos_beat2 :
  cover property (@(posedge clk) disable iff (!rst_n)
      frame_err && frame_err_kind == FrameErrMissingSos && expect_beat_q == beat_t'(2));
  c_frame_missing_sos_beat3 :
  cover property (@(posedge clk) disable iff (!rst_n)
      frame_err && frame_err_kind == FrameErrMissingSos && expect_beat_q == beat_t'(3));
  c_frame_channel_beat0 :
  cover property (@(posedge clk) disable iff (!rst_n)
      frame_err && frame_err_kind == FrameErrChannel && expect_beat_q == beat_t'(0));
  c_frame_channel_beat1 :
  cover property (@(posedge clk) disable iff (!rst_n)
      frame_err && frame_err_kind == FrameErrChannel && expect_beat_q == beat_t'(1));
  c_frame_channel_beat2 :
  cover property (@(posedge clk) disable iff (!rst_n)
      frame_err && frame_err_kind == FrameErrChannel && expect_beat_q == beat_t'(2));
  c_frame_channel_beat3 :
  cover property (@(posedge clk) disable iff (!rst_n)
      frame_err && frame_err_kind == FrameErrChannel && expect_beat_q == beat_t'(3));

endmodule
