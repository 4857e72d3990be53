module qh_blank_checker
  import qh_pkg::*;
#(
    parameter int unsigned Slots = NumSlots
) (
    input logic clk,
    input logic rst_n,

    // beat stream and boundary inputs
    input logic                      beat_valid,
    input beat_t                     beat_index,
    input logic                      beat_sos,
    input logic                      beat_slot_hit,
    input slot_t                     beat_slot,
    input logic                      beat_abort,
    input logic       [NumSlots-1:0] remap,
    input blank_cfg_t                cfg,
    input logic                      capture,
    input logic                      capture_half,

    // outputs
    input logic  decision,
    input logic  decision_half,
    input slot_t decision_slot,
    input logic  decision_blanked,
    input logic  blanked,
    input logic  reseed,

    // detector internals
    input logic [         Slots-1:0] unseed,
    input logic [         Slots-1:0] seeded,
    input logic [BlankMeanWidth-1:0] mean          [Slots],
    input logic [BlankKeptWidth-1:0] kept          [Slots],
    input logic                      snap_valid,
    input logic                      forward,
    input logic                      test_valid,
    input logic                      above_mean,
    input logic                      above_floor,
    input logic                      hold_active,
    input logic                      detect,
    input logic                      write_valid,
    input logic                      write_discard,
    input logic                      write_enable,
    input logic                      write_reload,
    input logic                      write_blank,
    input logic                      write,
    input logic [ $clog2(Slots)-1:0] write_detector
);

  localparam int unsigned DecisionLatency = 6;
  localparam int unsigned DetectorWidth = $clog2(Slots);
  localparam beat_t LastBeat = beat_t'(BeatsPerChannel - 1);

  typedef logic [DetectorWidth-1:0] detector_t;
  typedef logic [BlankRunWidth-1:0] run_t;

  typedef struct packed {
    logic  valid;
    logic  capture;
    logic  half;
    slot_t slot;
    logic  enable;
    run_t  run_limit;
    logic  stale;
  } due_t;

  function automatic detector_t detector_of(slot_t slot);
    return detector_t'(slot);
  endfunction

  // reference framing and parameters
  logic boundary;
  logic spec_enable_q;
  run_t spec_run_limit_q;
  blank_cfg_t spec_cfg_q;
  logic open_q;
  beat_t expect_q;
  slot_t open_slot_q;
  logic open_enable_q;
  run_t open_run_limit_q;
  logic complete;
  logic [Slots-1:0] unseed_now;

  assign boundary = beat_valid && beat_sos;

  always_comb begin
    unseed_now = '0;
    if (boundary) begin
      for (int s = 0; s < NumSlots; s++) begin
        unseed_now[s%Slots] = unseed_now[s%Slots] || remap[s];
      end
      if (cfg.enable && !spec_enable_q) begin
        unseed_now = '1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      spec_enable_q <= 1'b0;
      spec_run_limit_q <= '0;
      spec_cfg_q <= '0;
    end else if (boundary) begin
      spec_enable_q <= cfg.enable;
      spec_run_limit_q <= cfg.run_limit;
      spec_cfg_q <= cfg;
    end
  end

  assign complete = beat_valid && open_q && !beat_abort && (beat_index == LastBeat) &&
      (expect_q == LastBeat);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q   <= 1'b0;
      expect_q <= '0;
    end else if (beat_valid && (beat_index == '0)) begin
      open_q   <= beat_slot_hit;
      expect_q <= beat_t'(1);
    end else if (beat_valid && open_q && !beat_abort && (beat_index == expect_q)) begin
      open_q   <= beat_index != LastBeat;
      expect_q <= expect_q + beat_t'(1);
    end else if (beat_valid || beat_abort) begin
      open_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid && (beat_index == '0)) begin
      open_slot_q <= beat_slot;
      open_enable_q <= boundary ? cfg.enable : spec_enable_q;
      open_run_limit_q <= boundary ? cfg.run_limit : spec_run_limit_q;
    end
  end

  // snapshots on their way to a decision
  due_t due_q[DecisionLatency];
  due_t due;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      due_q <= '{default: '0};
    end else begin
      due_q[0] <= due_t'{
          valid: complete,
          capture: capture,
          half: capture_half,
          slot: open_slot_q,
          enable: open_enable_q,
          run_limit: open_run_limit_q,
          stale: 1'b0
      };
      for (int k = 1; k < DecisionLatency; k++) begin
        due_q[k] <= due_q[k-1];
        due_q[k].stale <= due_q[k-1].stale || unseed_now[detector_of(due_q[k-1].slot)];
      end
    end
  end

  assign due = due_q[DecisionLatency-1];

  // consecutive blanked snapshots and unseeded detectors, in snapshot order
  run_t run_count_q[Slots];
  logic [Slots-1:0] unseeded_q;
  detector_t due_detector;

  assign due_detector = detector_of(due.slot);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_count_q <= '{default: '0};
      unseeded_q  <= '1;
    end else begin
      if (due.valid) begin
        run_count_q[due_detector] <= blanked ? run_count_q[due_detector] + run_t'(1) : '0;
        if (due.enable && !due.stale) begin
          unseeded_q[due_detector] <= 1'b0;
        end
      end
      for (int d = 0; d < Slots; d++) begin
        if (unseed_now[d]) begin
          run_count_q[d] <= '0;
          unseeded_q[d]  <= 1'b1;
        end
      end
    end
  end

  // inputs
  a_remap_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) remap != '0 |-> boundary)
  else $error("qh_blank: remap away from an sos beat");

  a_capture_at_beat3 :
  assert property (@(posedge clk) disable iff (!rst_n)
      capture |-> beat_valid && beat_slot_hit && beat_index == LastBeat)
  else $error("qh_blank: capture away from beat 3 of a mapped channel");

  // decisions
  a_decision_due :
  assert property (@(posedge clk) disable iff (!rst_n) decision == (due.valid && due.capture))
  else $error("qh_blank: decision not %0d cycles after a captured snapshot", DecisionLatency);

  a_decision_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      decision |-> decision_slot == due.slot && decision_half == due.half)
  else $error("qh_blank: decision for slot %0d half %0d", decision_slot, decision_half);

  a_decision_blanked :
  assert property (@(posedge clk) disable iff (!rst_n) decision |-> decision_blanked == blanked)
  else $error("qh_blank: decision bit differs from the counter event");

  // counter events
  a_blanked_due :
  assert property (@(posedge clk) disable iff (!rst_n) blanked |-> due.valid && due.enable)
  else $error("qh_blank: blanked pulse without an enabled snapshot");

  a_reseed_due :
  assert property (@(posedge clk) disable iff (!rst_n) reseed |-> due.valid && due.enable)
  else $error("qh_blank: reseed pulse without an enabled snapshot");

  a_blanked_or_reseed :
  assert property (@(posedge clk) disable iff (!rst_n) !(blanked && reseed))
  else $error("qh_blank: one snapshot blanked and re-seeded");

  // run limit and seeding
  a_run_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      blanked |-> run_count_q[due_detector] < due.run_limit)
  else $error("qh_blank: slot %0d blanked past its run limit", due.slot);

  a_unseeded_keeps :
  assert property (@(posedge clk) disable iff (!rst_n)
      due.valid && due.enable && !due.stale && unseeded_q[due_detector] |-> !blanked && !reseed)
  else $error("qh_blank: unseeded slot %0d not seeded by its snapshot", due.slot);

  // state
  a_unseed_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> unseed == $past(unseed_now))
  else $error("qh_blank: unseed not one cycle after its boundary");

  a_write_enabled :
  assert property (@(posedge clk) disable iff (!rst_n)
      write == (write_valid && write_enable && !write_discard))
  else $error("qh_blank: write-back of a disabled or discarded snapshot");

  // state of the previous cycle
  logic past_valid_q;
  logic [Slots-1:0] full_write_q;
  logic [BlankMeanWidth-1:0] mean_past_q[Slots];
  logic [BlankKeptWidth-1:0] kept_past_q[Slots];

  always_ff @(posedge clk) begin
    past_valid_q <= rst_n;
    mean_past_q  <= mean;
    kept_past_q  <= kept;
    for (int d = 0; d < Slots; d++) begin
      full_write_q[d] <= write && !write_blank && (write_detector == detector_t'(d));
    end
  end

  for (genvar d = 0; d < Slots; d++) begin : g_detector
    a_unseed_seeded :
    assert property (@(posedge clk) disable iff (!rst_n) unseed[d] |=> !seeded[d])
    else $error("qh_blank: detector %0d seeded after its unseed", d);

    // mean and kept change only on a kept or seeding write-back, never on a
    // blanked one
    a_mean_kept_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        past_valid_q && !full_write_q[d] |-> mean[d] == mean_past_q[d] && kept[d] == kept_past_q[d])
    else $error("qh_blank: detector %0d mean or kept changed without a kept snapshot", d);
  end

  // quiet outputs in reset
  always_comb begin
    if (!rst_n) begin
      a_reset_quiet : assert (!decision && !blanked && !reseed);
    end
  end

  logic in_flight;
  always_comb begin
    in_flight = 1'b0;
    for (int k = 0; k < DecisionLatency; k++) begin
      in_flight = in_flight || due_q[k].valid;
    end
  end

  // stage 5 of the previous cycle
  logic detect_q;
  always_ff @(posedge clk) detect_q <= test_valid && detect;

  // cover points
  c_blank_seed :
  cover property (@(posedge clk) disable iff (!rst_n) write && write_reload && !reseed);
  c_blank_detect :
  cover property (@(posedge clk) disable iff (!rst_n) blanked && detect_q);
  c_blank_hold_only :
  cover property (@(posedge clk) disable iff (!rst_n) blanked && !detect_q);
  c_blank_reseed :
  cover property (@(posedge clk) disable iff (!rst_n) reseed);
  c_blank_floor :
  cover property (@(posedge clk) disable iff (!rst_n)
      test_valid && above_mean && !above_floor && !hold_active);
  c_blank_enable :
  cover property (@(posedge clk) disable iff (!rst_n) boundary && cfg.enable && !spec_enable_q);
  c_blank_remap_unseed :
  cover property (@(posedge clk) disable iff (!rst_n)
      boundary && remap != '0 && (unseed_now & seeded) != '0);
  c_blank_discard :
  cover property (@(posedge clk) disable iff (!rst_n) write_valid && write_enable && write_discard);
  c_blank_param_change :
  cover property (@(posedge clk) disable iff (!rst_n) boundary && cfg != spec_cfg_q && in_flight);
  c_blank_forward :
  cover property (@(posedge clk) disable iff (!rst_n) snap_valid && forward);

endmodule
