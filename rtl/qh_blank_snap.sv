module qh_blank_snap
  import qh_pkg::*;
#(
    parameter int unsigned Slots = NumSlots
) (
    input logic clk,
    input logic rst_n,

    // presented beat
    input logic       beat_valid,
    input beat_data_t beat_data,
    input beat_t      beat_index,
    input logic       beat_sos,
    input logic       beat_slot_hit,
    input slot_t      beat_slot,
    input logic       beat_abort,

    // boundary inputs, aligned with the sos beat
    input logic       [NumSlots-1:0] remap,
    input blank_cfg_t                cfg,

    // capture of the snapshot whose beat 3 is presented
    input logic capture,
    input logic capture_half,

    // complete snapshot, two cycles after its beat 3
    output logic       snap_valid,
    output slot_t      snap_slot,
    output blank_cfg_t snap_cfg,
    output logic       snap_capture,
    output logic       snap_half,
    output power_t     snap_power,

    // detectors to unseed, one cycle after the boundary
    output logic [Slots-1:0] unseed
);

  localparam int unsigned SquareWidth = 2 * SampleWidth - 1;
  localparam int unsigned SquaresPerBeat = 2 * InputsPerBeat;
  localparam int unsigned SquareGroups = 2;
  localparam int unsigned SquaresPerGroup = SquaresPerBeat / SquareGroups;
  localparam int unsigned GroupSumWidth = SquareWidth + $clog2(SquaresPerGroup);
  localparam beat_t LastBeat = beat_t'(BeatsPerChannel - 1);

  typedef logic [SquareWidth-1:0] square_t;
  typedef logic [GroupSumWidth-1:0] group_sum_t;

  typedef struct packed {
    slot_t      slot;
    blank_cfg_t cfg;
    logic       capture;
    logic       half;
  } snap_ctx_t;

  // The square of -128 is 2^14, so the sign bit of every product is zero.
  function automatic square_t square(logic signed [SampleWidth-1:0] value);
    // verilator lint_off UNUSEDSIGNAL
    logic signed [2*SampleWidth-1:0] product;
    // verilator lint_on UNUSEDSIGNAL
    product = value * value;
    return square_t'(product);
  endfunction

  logic boundary;
  logic enable_rise;
  blank_cfg_t spec_cfg_q;
  blank_cfg_t cfg_now;
  logic [Slots-1:0] remap_folded;

  logic open_q;
  beat_t expect_q;
  slot_t open_slot_q;
  blank_cfg_t open_cfg_q;
  logic start;
  logic extend;
  logic complete;

  square_t [SquaresPerBeat-1:0] squares;
  square_t [SquaresPerBeat-1:0] square_q;
  logic square_valid_q;
  logic square_first_q;
  logic square_last_q;
  snap_ctx_t square_ctx_q;

  group_sum_t [SquareGroups-1:0] group_sum;
  group_sum_t [SquareGroups-1:0] group_q;
  logic group_valid_q;
  logic group_first_q;
  logic group_last_q;
  snap_ctx_t group_ctx_q;

  power_t acc_q;
  power_t power;

  // spectrum parameters
  assign boundary = beat_valid && beat_sos;
  assign cfg_now  = boundary ? cfg : spec_cfg_q;

  // The sampled enable resets to 0, so the snapshots ahead of the first
  // boundary leave every detector alone whatever the other fields hold.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      spec_cfg_q <= '0;
    end else if (boundary) begin
      spec_cfg_q <= cfg;
    end
  end

  // unseeding
  // A bank of fewer detectors than slots, as in the proof, gives slot s the
  // detector s mod Slots, and a remap of any of those slots unseeds it.
  assign enable_rise = cfg.enable && !spec_cfg_q.enable;

  always_comb begin
    remap_folded = '0;
    for (int s = 0; s < NumSlots; s++) begin
      remap_folded[s%Slots] = remap_folded[s%Slots] || remap[s];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      unseed <= '0;
    end else if (boundary) begin
      unseed <= remap_folded | {Slots{enable_rise}};
    end else begin
      unseed <= '0;
    end
  end

  // snapshot framing
  // An abort ends the open snapshot ahead of a beat in the same cycle.
  assign start = beat_valid && beat_slot_hit && (beat_index == '0);
  assign extend = beat_valid && !beat_abort && open_q && (beat_index != '0) &&
      (beat_index == expect_q);
  assign complete = extend && (beat_index == LastBeat);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q   <= 1'b0;
      expect_q <= '0;
    end else if (start) begin
      open_q   <= 1'b1;
      expect_q <= beat_t'(1);
    end else if (extend) begin
      open_q   <= !complete;
      expect_q <= expect_q + beat_t'(1);
    end else if (beat_valid || beat_abort) begin
      open_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      open_slot_q <= beat_slot;
      open_cfg_q  <= cfg_now;
    end
  end

  // squares
  always_comb begin
    for (int j = 0; j < InputsPerBeat; j++) begin
      squares[2*j]   = square(beat_data[j].re);
      squares[2*j+1] = square(beat_data[j].im);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      square_valid_q <= 1'b0;
      square_first_q <= 1'b0;
      square_last_q  <= 1'b0;
    end else begin
      square_valid_q <= start || extend;
      square_first_q <= start;
      square_last_q  <= complete;
    end
  end

  always_ff @(posedge clk) begin
    if (start || extend) begin
      square_q <= squares;
    end
    if (complete) begin
      square_ctx_q <= snap_ctx_t'{
          slot: open_slot_q,
          cfg: open_cfg_q,
          capture: capture,
          half: capture_half
      };
    end
  end

  // group sums
  always_comb begin
    for (int g = 0; g < SquareGroups; g++) begin
      group_sum[g] = '0;
      for (int k = 0; k < SquaresPerGroup; k++) begin
        group_sum[g] = group_sum[g] + GroupSumWidth'(square_q[g*SquaresPerGroup+k]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_valid_q <= 1'b0;
      group_first_q <= 1'b0;
      group_last_q  <= 1'b0;
    end else begin
      group_valid_q <= square_valid_q;
      group_first_q <= square_first_q;
      group_last_q  <= square_last_q;
    end
  end

  always_ff @(posedge clk) begin
    if (square_valid_q) begin
      group_q <= group_sum;
    end
    if (square_last_q) begin
      group_ctx_q <= square_ctx_q;
    end
  end

  // four-beat accumulation
  assign power = (group_first_q ? '0 : acc_q) + power_t'(group_q[0]) + power_t'(group_q[1]);

  always_ff @(posedge clk) begin
    if (group_valid_q) begin
      acc_q <= power;
    end
  end

  assign snap_valid = group_valid_q && group_last_q;
  assign snap_slot = group_ctx_q.slot;
  assign snap_cfg = group_ctx_q.cfg;
  assign snap_capture = group_ctx_q.capture;
  assign snap_half = group_ctx_q.half;
  assign snap_power = power;

endmodule
