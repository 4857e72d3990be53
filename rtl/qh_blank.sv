module qh_blank
  import qh_pkg::*;
#(
    parameter int unsigned Slots = NumSlots
) (
    input logic clk,
    input logic rst_n,

    qh_beat_if.sink       beat,
    qh_slotmap_if.monitor slotmap,
    qh_blank_if.blank     blank,
    qh_blank_csr_if.blank csr
);

  logic snap_valid;
  slot_t snap_slot;
  blank_cfg_t snap_cfg;
  logic snap_capture;
  logic snap_half;
  power_t snap_power;
  logic [Slots-1:0] unseed;

  logic decision;
  logic blanked;
  logic reseed;

  qh_blank_snap #(
      .Slots(Slots)
  ) u_snap (
      .clk          (clk),
      .rst_n        (rst_n),
      .beat_valid   (beat.valid),
      .beat_data    (beat.data),
      .beat_index   (beat.beat),
      .beat_sos     (beat.sos),
      .beat_slot_hit(beat.slot_hit),
      .beat_slot    (beat.slot),
      .beat_abort   (beat.abort),
      .remap        (slotmap.remap),
      .cfg          (csr.cfg),
      .capture      (blank.capture),
      .capture_half (blank.capture_half),
      .snap_valid   (snap_valid),
      .snap_slot    (snap_slot),
      .snap_cfg     (snap_cfg),
      .snap_capture (snap_capture),
      .snap_half    (snap_half),
      .snap_power   (snap_power),
      .unseed       (unseed)
  );

  qh_blank_detect #(
      .Slots(Slots)
  ) u_detect (
      .clk             (clk),
      .rst_n           (rst_n),
      .snap_valid      (snap_valid),
      .snap_slot       (snap_slot),
      .snap_cfg        (snap_cfg),
      .snap_capture    (snap_capture),
      .snap_half       (snap_half),
      .snap_power      (snap_power),
      .unseed          (unseed),
      .decision        (decision),
      .decision_half   (blank.decision_half),
      .decision_slot   (blank.decision_slot),
      .decision_blanked(blank.decision_blanked),
      .blanked         (blanked),
      .reseed          (reseed)
  );

  // pulses are low from the first cycle of reset
  assign blank.decision = decision && rst_n;
  assign csr.blanked = blanked && rst_n;
  assign csr.reseed = reseed && rst_n;

endmodule
