module qh_blank_detect
  import qh_pkg::*;
#(
    parameter int unsigned Slots = NumSlots
) (
    input logic clk,
    input logic rst_n,

    // complete snapshot at the read stage
    input logic       snap_valid,
    input slot_t      snap_slot,
    input blank_cfg_t snap_cfg,
    input logic       snap_capture,
    input logic       snap_half,
    input power_t     snap_power,

    // detectors to unseed, one cycle after the boundary
    input logic [Slots-1:0] unseed,

    // decision of a captured snapshot
    output logic  decision,
    output logic  decision_half,
    output slot_t decision_slot,
    output logic  decision_blanked,

    // counter events
    output logic blanked,
    output logic reseed
);

  localparam int unsigned DetectorWidth = $clog2(Slots);
  localparam int unsigned MeanHighWidth = 24;
  localparam int unsigned MeanLowWidth = BlankMeanWidth - MeanHighWidth;
  localparam int unsigned ProductWidth = MeanHighWidth + BlankThresholdWidth;
  localparam int unsigned NibbleWidth = BlankThresholdWidth / 2;
  localparam int unsigned PartialWidth = MeanHighWidth + NibbleWidth;
  localparam int unsigned PowerScale = BlankFracWidth + BlankThresholdFrac - MeanLowWidth;
  localparam int unsigned DiffWidth = BlankMeanWidth + 1;
  localparam int unsigned BitLengthWidth = $clog2(BlankKeptWidth + 1);

  typedef logic [DetectorWidth-1:0] detector_t;
  typedef logic [BlankMeanWidth-1:0] mean_t;
  typedef logic [BlankKeptWidth-1:0] kept_t;
  typedef logic [BlankHoldWidth-1:0] hold_t;
  typedef logic [BlankRunWidth-1:0] run_t;
  typedef logic [BlankShiftWidth-1:0] avg_shift_t;
  typedef logic [PartialWidth-1:0] partial_t;
  typedef logic [ProductWidth-1:0] product_t;
  typedef logic signed [DiffWidth-1:0] diff_t;

  localparam kept_t KeptMax = kept_t'(BlankKeptMax);

  typedef struct packed {
    mean_t mean;
    kept_t kept;
    hold_t hold;
    run_t  run;
  } state_t;

  // stage 3: state and snapshot
  typedef struct packed {
    logic       discard;
    slot_t      slot;
    blank_cfg_t cfg;
    logic       capture;
    logic       half;
    power_t     power;
    logic       seeded;
    state_t     state;
  } read_stage_t;

  // stage 4: partial products and difference
  typedef struct packed {
    logic       discard;
    slot_t      slot;
    logic       capture;
    logic       half;
    hold_t      hold_load;
    power_t     power;
    logic       enable;
    logic       seed;
    partial_t   product_low;
    partial_t   product_high;
    diff_t      diff;
    avg_shift_t shift;
    mean_t      mean;
    logic       above_floor;
    logic       hold_active;
    logic       run_full;
    kept_t      kept_next;
    hold_t      hold_next;
    run_t       run_next;
  } product_stage_t;

  // stage 5: product and scaled difference
  typedef struct packed {
    logic     discard;
    slot_t    slot;
    logic     capture;
    logic     half;
    hold_t    hold_load;
    power_t   power;
    logic     enable;
    logic     seed;
    product_t product;
    diff_t    scaled;
    mean_t    mean;
    logic     above_floor;
    logic     hold_active;
    logic     run_full;
    kept_t    kept_next;
    hold_t    hold_next;
    run_t     run_next;
  } compare_stage_t;

  // stage 6: write-back
  typedef struct packed {
    logic   discard;
    slot_t  slot;
    power_t power;
    logic   enable;
    logic   reload;
    logic   blank;
    mean_t  mean;
    kept_t  kept;
    hold_t  hold;
    run_t   run;
  } write_stage_t;

  function automatic detector_t detector_of(slot_t slot);
    return detector_t'(slot);
  endfunction

  function automatic logic [BitLengthWidth-1:0] bit_length(kept_t value);
    logic [BitLengthWidth-1:0] length;
    length = '0;
    for (int b = 0; b < BlankKeptWidth; b++) begin
      if (value[b]) begin
        length = BitLengthWidth'(b + 1);
      end
    end
    return length;
  endfunction

  logic [Slots-1:0] seeded_q;
  mean_t mean_q[Slots];
  kept_t kept_q[Slots];
  hold_t hold_q[Slots];
  run_t run_q[Slots];

  logic read_valid_q;
  read_stage_t read_q;
  logic product_valid_q;
  product_stage_t product_q;
  logic compare_valid_q;
  compare_stage_t compare_q;
  logic write_valid_q;
  write_stage_t write_q;

  detector_t snap_detector;
  detector_t write_detector;
  logic write;
  logic write_all;
  logic forward;
  state_t stored;
  state_t written;
  logic read_seeded;
  state_t read_state;

  // write-back
  // The unseed of a boundary lands one cycle after it, when every snapshot
  // that ended before the boundary has read its state. A later write-back of
  // such a snapshot is dropped, and one landing in that cycle is overridden.
  assign write_detector = detector_of(write_q.slot);
  assign write = write_valid_q && !write_q.discard && write_q.enable;
  assign write_all = write && !write_q.blank;

  always_comb begin
    if (write_q.reload) begin
      written.mean = {write_q.power, BlankFracWidth'(0)};
      written.kept = kept_t'(1);
    end else begin
      written.mean = write_q.mean;
      written.kept = write_q.kept;
    end
    written.hold = write_q.hold;
    written.run  = write_q.run;
  end

  always_ff @(posedge clk) begin
    for (int d = 0; d < Slots; d++) begin
      if (!rst_n || unseed[d]) begin
        seeded_q[d] <= 1'b0;
      end else if (write && (write_detector == detector_t'(d))) begin
        seeded_q[d] <= 1'b1;
      end
    end
  end

  // An unseeded detector is always seeded by its next snapshot, so the
  // fields below are never used before they are written and need no reset.
  always_ff @(posedge clk) begin
    for (int d = 0; d < Slots; d++) begin
      if (write && (write_detector == detector_t'(d))) begin
        hold_q[d] <= written.hold;
        run_q[d]  <= written.run;
        if (write_all) begin
          mean_q[d] <= written.mean;
          kept_q[d] <= written.kept;
        end
      end
    end
  end

  // stage 2, state read
  // Two snapshots of one slot can end 4 cycles apart, so the second reads in
  // the cycle in which the first writes back and takes the written fields.
  assign snap_detector = detector_of(snap_slot);
  assign forward = write && (write_detector == snap_detector);

  always_comb begin
    stored.mean = mean_q[snap_detector];
    stored.kept = kept_q[snap_detector];
    stored.hold = hold_q[snap_detector];
    stored.run  = run_q[snap_detector];
    read_seeded = seeded_q[snap_detector] || forward;
    read_state  = stored;
    if (forward) begin
      read_state.hold = written.hold;
      read_state.run  = written.run;
      if (write_all) begin
        read_state.mean = written.mean;
        read_state.kept = written.kept;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= snap_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (snap_valid) begin
      read_q <= read_stage_t'{
          discard: unseed[snap_detector],
          slot: snap_slot,
          cfg: snap_cfg,
          capture: snap_capture,
          half: snap_half,
          power: snap_power,
          seeded: read_seeded,
          state: read_state
      };
    end
  end

  // stage 3, partial products and the difference to the mean
  logic [MeanHighWidth-1:0] mean_high;
  logic [BitLengthWidth-1:0] kept_length;
  avg_shift_t avg_shift;
  product_stage_t product_next;

  assign mean_high = read_q.state.mean[BlankMeanWidth-1:MeanLowWidth];
  assign kept_length = bit_length(read_q.state.kept);
  assign avg_shift = (kept_length > BitLengthWidth'(read_q.cfg.shift)) ?
      read_q.cfg.shift : avg_shift_t'(kept_length);

  always_comb begin
    product_next.discard = read_q.discard || unseed[detector_of(read_q.slot)];
    product_next.slot = read_q.slot;
    product_next.capture = read_q.capture;
    product_next.half = read_q.half;
    product_next.hold_load = read_q.cfg.hold;
    product_next.power = read_q.power;
    product_next.enable = read_q.cfg.enable;
    product_next.seed = !read_q.seeded;
    product_next.product_low = partial_t'(read_q.cfg.threshold[NibbleWidth-1:0]) *
        partial_t'(mean_high);
    product_next.product_high = partial_t'(read_q.cfg.threshold[BlankThresholdWidth-1:NibbleWidth]) *
        partial_t'(mean_high);
    product_next.diff = $signed({1'b0, read_q.power, BlankFracWidth'(0)}) -
        $signed({1'b0, read_q.state.mean});
    product_next.shift = avg_shift;
    product_next.mean = read_q.state.mean;
    product_next.above_floor = read_q.power > read_q.cfg.floor;
    product_next.hold_active = read_q.state.hold != '0;
    product_next.run_full = read_q.state.run >= read_q.cfg.run_limit;
    product_next.kept_next = (read_q.state.kept == KeptMax) ? KeptMax :
        read_q.state.kept + kept_t'(1);
    product_next.hold_next = read_q.state.hold - hold_t'(1);
    product_next.run_next = read_q.state.run + run_t'(1);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      product_valid_q <= 1'b0;
    end else begin
      product_valid_q <= read_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid_q) begin
      product_q <= product_next;
    end
  end

  // stage 4, product and the scaled difference
  compare_stage_t compare_next;

  always_comb begin
    compare_next.discard = product_q.discard || unseed[detector_of(product_q.slot)];
    compare_next.slot = product_q.slot;
    compare_next.capture = product_q.capture;
    compare_next.half = product_q.half;
    compare_next.hold_load = product_q.hold_load;
    compare_next.power = product_q.power;
    compare_next.enable = product_q.enable;
    compare_next.seed = product_q.seed;
    compare_next.product = product_t'(product_q.product_low) +
        (product_t'(product_q.product_high) << NibbleWidth);
    compare_next.scaled = product_q.diff >>> product_q.shift;
    compare_next.mean = product_q.mean;
    compare_next.above_floor = product_q.above_floor;
    compare_next.hold_active = product_q.hold_active;
    compare_next.run_full = product_q.run_full;
    compare_next.kept_next = product_q.kept_next;
    compare_next.hold_next = product_q.hold_next;
    compare_next.run_next = product_q.run_next;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      compare_valid_q <= 1'b0;
    end else begin
      compare_valid_q <= product_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (product_valid_q) begin
      compare_q <= compare_next;
    end
  end

  // stage 5, detection and the updated mean
  logic above_mean;
  logic detect;
  logic candidate;
  logic testing;
  logic reload;
  logic blank;
  write_stage_t write_next;

  // The updated mean lies between the old mean and P << 15, so the sign bit
  // of the sum is always zero.
  // verilator lint_off UNUSEDSIGNAL
  diff_t mean_sum;
  // verilator lint_on UNUSEDSIGNAL

  assign above_mean = product_t'({compare_q.power, PowerScale'(0)}) > compare_q.product;
  assign detect = above_mean && compare_q.above_floor;
  assign candidate = detect || compare_q.hold_active;
  assign testing = compare_q.enable && !compare_q.seed;
  assign reload = compare_q.enable && (compare_q.seed || (candidate && compare_q.run_full));
  assign blank = testing && candidate && !compare_q.run_full;

  assign mean_sum = $signed({1'b0, compare_q.mean}) + compare_q.scaled;

  always_comb begin
    write_next.discard = compare_q.discard || unseed[detector_of(compare_q.slot)];
    write_next.slot = compare_q.slot;
    write_next.power = compare_q.power;
    write_next.enable = compare_q.enable;
    write_next.reload = reload;
    write_next.blank = blank;
    write_next.mean = mean_t'(mean_sum);
    write_next.kept = compare_q.kept_next;
    write_next.hold = '0;
    write_next.run = '0;
    if (blank) begin
      write_next.hold = detect ? compare_q.hold_load : compare_q.hold_next;
      write_next.run  = compare_q.run_next;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_valid_q <= 1'b0;
    end else begin
      write_valid_q <= compare_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (compare_valid_q) begin
      write_q <= write_next;
    end
  end

  // decision and counter events, with the write-back stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decision <= 1'b0;
      decision_blanked <= 1'b0;
      blanked <= 1'b0;
      reseed <= 1'b0;
    end else begin
      decision <= compare_valid_q && compare_q.capture;
      decision_blanked <= compare_valid_q && compare_q.capture && blank;
      blanked <= compare_valid_q && blank;
      reseed <= compare_valid_q && testing && reload;
    end
  end

  always_ff @(posedge clk) begin
    if (compare_valid_q) begin
      decision_half <= compare_q.half;
      decision_slot <= compare_q.slot;
    end
  end

endmodule
