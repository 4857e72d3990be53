module qh_blank_formal
  import qh_pkg::*;
#(
    parameter int unsigned Slots = 2
) (
    input logic clk,
    input logic rst_n,

    input logic                      beat_valid,
    input beat_data_t                beat_data,
    input beat_t                     beat_index,
    input logic                      beat_sos,
    input logic                      beat_slot_hit,
    input slot_t                     beat_slot,
    input logic                      beat_abort,
    input logic       [NumSlots-1:0] remap,
    input blank_cfg_t                cfg,
    input logic                      capture,
    input logic                      capture_half
);

  localparam int unsigned DecisionLatency = 6;
  localparam int unsigned DetectorWidth = $clog2(Slots);
  localparam beat_t LastBeat = beat_t'(BeatsPerChannel - 1);

  typedef logic [DetectorWidth-1:0] detector_t;
  typedef logic [BlankRunWidth-1:0] run_t;

  qh_beat_if beat ();
  qh_slotmap_if slotmap ();
  qh_blank_if blank ();
  qh_blank_csr_if csr ();

  assign beat.valid = beat_valid;
  assign beat.data = beat_data;
  assign beat.channel = '0;
  assign beat.beat = beat_index;
  assign beat.sos = beat_sos;
  assign beat.slot_hit = beat_slot_hit;
  assign beat.slot = beat_slot;
  assign beat.abort = beat_abort;
  assign slotmap.mapped = '0;
  assign slotmap.channel = '0;
  assign slotmap.gen = '0;
  assign slotmap.remap = remap;
  assign blank.capture = capture;
  assign blank.capture_half = capture_half;
  assign csr.cfg = cfg;

  qh_blank #(
      .Slots(Slots)
  ) u_blank (
      .clk    (clk),
      .rst_n  (rst_n),
      .beat   (beat),
      .slotmap(slotmap),
      .blank  (blank),
      .csr    (csr)
  );

  // reset in the first cycle
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb if (!started) assume (!rst_n);

  // reference framing and the parameters of each snapshot
  logic boundary;
  logic spec_enable;
  run_t spec_run_limit;
  logic open;
  beat_t expect_beat;
  detector_t open_detector;
  logic open_enable;
  run_t open_run_limit;
  logic complete;
  logic [Slots-1:0] unseed_now;

  assign boundary = beat_valid && beat_sos;

  always_comb begin
    unseed_now = '0;
    if (boundary) begin
      for (int s = 0; s < NumSlots; s++) begin
        unseed_now[s%Slots] = unseed_now[s%Slots] || remap[s];
      end
      if (cfg.enable && !spec_enable) begin
        unseed_now = '1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      spec_enable <= 1'b0;
      spec_run_limit <= '0;
    end else if (boundary) begin
      spec_enable <= cfg.enable;
      spec_run_limit <= cfg.run_limit;
    end
  end

  assign complete = beat_valid && open && !beat_abort && (beat_index == LastBeat) &&
      (expect_beat == LastBeat);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open <= 1'b0;
      expect_beat <= '0;
    end else if (beat_valid && (beat_index == '0)) begin
      open <= beat_slot_hit;
      expect_beat <= beat_t'(1);
    end else if (beat_valid && open && !beat_abort && (beat_index == expect_beat)) begin
      open <= beat_index != LastBeat;
      expect_beat <= expect_beat + beat_t'(1);
    end else if (beat_valid || beat_abort) begin
      open <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid && (beat_index == '0)) begin
      open_detector <= detector_t'(beat_slot);
      open_enable <= boundary ? cfg.enable : spec_enable;
      open_run_limit <= boundary ? cfg.run_limit : spec_run_limit;
    end
  end

  // snapshots on their way to a decision
  logic [DecisionLatency-1:0] due_valid;
  logic [DecisionLatency-1:0] due_enable;
  detector_t [DecisionLatency-1:0] due_detector;
  run_t [DecisionLatency-1:0] due_run_limit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      due_valid <= '0;
    end else begin
      due_valid <= {due_valid[DecisionLatency-2:0], complete};
    end
    due_enable <= {due_enable[DecisionLatency-2:0], open_enable};
    due_detector <= {due_detector[DecisionLatency-2:0], open_detector};
    due_run_limit <= {due_run_limit[DecisionLatency-2:0], open_run_limit};
  end

  // consecutive blanked snapshots of each detector, in snapshot order
  logic last_valid;
  logic last_enable;
  detector_t last_detector;
  run_t last_run_limit;
  run_t [Slots-1:0] run_count;

  assign last_valid = due_valid[DecisionLatency-1];
  assign last_enable = due_enable[DecisionLatency-1];
  assign last_detector = due_detector[DecisionLatency-1];
  assign last_run_limit = due_run_limit[DecisionLatency-1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int d = 0; d < Slots; d++) begin
        run_count[d] <= '0;
      end
    end else begin
      for (int d = 0; d < Slots; d++) begin
        if (unseed_now[d]) begin
          run_count[d] <= '0;
        end else if (last_valid && last_detector == detector_t'(d)) begin
          run_count[d] <= csr.blanked ? run_count[d] + run_t'(1) : '0;
        end
      end
    end
  end

  // no run of blanked snapshots longer than the run limit
  always_comb begin
    if (started && rst_n) begin
      a_blanked_due : assert (!csr.blanked || (last_valid && last_enable));
      if (csr.blanked) begin
        a_run_limit : assert (run_count[last_detector] < last_run_limit);
      end
    end
  end

  // invariants for the induction, tying the wrapper's framing, snapshots and
  // run counts to the unit's own state
  detector_t square_detector;
  detector_t group_detector;
  detector_t read_detector;
  detector_t product_detector;
  detector_t compare_detector;
  detector_t write_detector;

  assign square_detector = detector_t'(u_blank.u_snap.square_ctx_q.slot);
  assign group_detector = detector_t'(u_blank.u_snap.group_ctx_q.slot);
  assign read_detector = detector_t'(u_blank.u_detect.read_q.slot);
  assign product_detector = detector_t'(u_blank.u_detect.product_q.slot);
  assign compare_detector = detector_t'(u_blank.u_detect.compare_q.slot);
  assign write_detector = detector_t'(u_blank.u_detect.write_q.slot);

  always_comb begin
    if (started && rst_n) begin
      // framing and sampled parameters
      a_inv_open : assert (open == u_blank.u_snap.open_q);
      if (open) begin
        a_inv_expect : assert (expect_beat == u_blank.u_snap.expect_q);
        a_inv_open_slot : assert (open_detector == detector_t'(u_blank.u_snap.open_slot_q));
        a_inv_open_enable : assert (open_enable == u_blank.u_snap.open_cfg_q.enable);
        a_inv_open_limit : assert (open_run_limit == u_blank.u_snap.open_cfg_q.run_limit);
      end
      a_inv_spec_enable : assert (spec_enable == u_blank.u_snap.spec_cfg_q.enable);
      a_inv_spec_limit : assert (spec_run_limit == u_blank.u_snap.spec_cfg_q.run_limit);

      // one snapshot in any four cycles, and the next one still framing
      a_inv_spacing_0 : assert ((due_valid[3:0] & (due_valid[3:0] - 4'd1)) == '0);
      a_inv_spacing_1 : assert ((due_valid[4:1] & (due_valid[4:1] - 4'd1)) == '0);
      a_inv_spacing_2 : assert ((due_valid[5:2] & (due_valid[5:2] - 4'd1)) == '0);
      if (open) begin
        a_inv_framing_0 : assert (!due_valid[0]);
        a_inv_framing_1 : assert (!due_valid[1] || expect_beat <= beat_t'(1));
        a_inv_framing_2 : assert (!due_valid[2] || expect_beat <= beat_t'(2));
      end

      // the same snapshots in the unit's stages
      a_inv_square :
      assert (due_valid[0] == (u_blank.u_snap.square_valid_q && u_blank.u_snap.square_last_q));
      a_inv_group :
      assert (due_valid[1] == (u_blank.u_snap.group_valid_q && u_blank.u_snap.group_last_q));
      a_inv_read : assert (due_valid[2] == u_blank.u_detect.read_valid_q);
      a_inv_product : assert (due_valid[3] == u_blank.u_detect.product_valid_q);
      a_inv_compare : assert (due_valid[4] == u_blank.u_detect.compare_valid_q);
      a_inv_write : assert (due_valid[5] == u_blank.u_detect.write_valid_q);
      if (due_valid[0]) begin
        a_inv_square_ctx :
        assert (due_detector[0] == square_detector &&
            due_enable[0] == u_blank.u_snap.square_ctx_q.cfg.enable &&
            due_run_limit[0] == u_blank.u_snap.square_ctx_q.cfg.run_limit);
      end
      if (due_valid[1]) begin
        a_inv_group_ctx :
        assert (due_detector[1] == group_detector &&
            due_enable[1] == u_blank.u_snap.group_ctx_q.cfg.enable &&
            due_run_limit[1] == u_blank.u_snap.group_ctx_q.cfg.run_limit);
      end
      if (due_valid[2]) begin
        a_inv_read_ctx :
        assert (due_detector[2] == read_detector &&
            due_enable[2] == u_blank.u_detect.read_q.cfg.enable &&
            due_run_limit[2] == u_blank.u_detect.read_q.cfg.run_limit);
        if (u_blank.u_detect.read_q.discard) begin
          a_inv_read_discard : assert (!u_blank.u_detect.seeded_q[read_detector]);
        end
        if (u_blank.u_detect.read_q.cfg.enable && u_blank.u_detect.read_q.seeded) begin
          a_inv_read_run : assert (run_count[read_detector] <= u_blank.u_detect.read_q.state.run);
        end
      end
      if (due_valid[3]) begin
        a_inv_product_ctx :
        assert (due_detector[3] == product_detector &&
            due_enable[3] == u_blank.u_detect.product_q.enable);
        if (u_blank.u_detect.product_q.discard) begin
          a_inv_product_discard : assert (!u_blank.u_detect.seeded_q[product_detector]);
        end
        if (u_blank.u_detect.product_q.enable && !u_blank.u_detect.product_q.seed) begin
          a_inv_product_run :
          assert (run_count[product_detector] < u_blank.u_detect.product_q.run_next ||
              u_blank.u_detect.product_q.run_next == '0);
        end
        if (!u_blank.u_detect.product_q.run_full) begin
          a_inv_product_limit :
          assert (u_blank.u_detect.product_q.run_next <= due_run_limit[3] &&
              u_blank.u_detect.product_q.run_next != '0);
        end
      end
      if (due_valid[4]) begin
        a_inv_compare_ctx :
        assert (due_detector[4] == compare_detector &&
            due_enable[4] == u_blank.u_detect.compare_q.enable);
        if (u_blank.u_detect.compare_q.discard) begin
          a_inv_compare_discard : assert (!u_blank.u_detect.seeded_q[compare_detector]);
        end
        if (u_blank.u_detect.compare_q.enable && !u_blank.u_detect.compare_q.seed) begin
          a_inv_compare_run :
          assert (run_count[compare_detector] < u_blank.u_detect.compare_q.run_next ||
              u_blank.u_detect.compare_q.run_next == '0);
        end
        if (!u_blank.u_detect.compare_q.run_full) begin
          a_inv_compare_limit :
          assert (u_blank.u_detect.compare_q.run_next <= due_run_limit[4] &&
              u_blank.u_detect.compare_q.run_next != '0);
        end
      end
      if (due_valid[5]) begin
        a_inv_write_ctx :
        assert (due_detector[5] == write_detector &&
            due_enable[5] == u_blank.u_detect.write_q.enable);
        if (u_blank.u_detect.write_q.discard) begin
          a_inv_write_discard : assert (!u_blank.u_detect.seeded_q[write_detector]);
        end
        if (u_blank.u_detect.write_q.blank) begin
          a_inv_write_run :
          assert (run_count[write_detector] < u_blank.u_detect.write_q.run &&
              u_blank.u_detect.write_q.run <= due_run_limit[5]);
        end
      end
    end
  end

  // the stored run of a seeded detector
  for (genvar d = 0; d < Slots; d++) begin : g_detector
    always_comb begin
      if (started && rst_n && u_blank.u_detect.seeded_q[d]) begin
        a_inv_stored_run : assert (run_count[d] <= u_blank.u_detect.run_q[d]);
      end
    end
  end

  // a run that reaches its limit, and the re-seed that ends it
  always_comb begin
    if (started && rst_n) begin
      c_run_limit : cover (csr.blanked && (run_count[last_detector] + run_t'(1) == last_run_limit));
      c_reseed : cover (csr.reseed && last_run_limit != '0);
    end
  end

endmodule
