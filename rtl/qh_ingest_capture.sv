module qh_ingest_capture
  import qh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // framing decisions in the cycle of acceptance
    input logic boundary,
    input logic present,
    input logic last,
    input logic discard,

    // presented beat
    input beat_data_t                     beat_data,
    input beat_t                          beat_index,
    input logic       [InputsPerBeat-1:0] beat_clip,
    input logic                           slot_hit,
    input slot_t                          slot,

    // marks and generations
    input logic [NumSlots-1:0] mark_start,
    input logic [NumSlots-1:0] mark_close,
    input logic [NumSlots-1:0] mark_start_new,
    input logic [NumSlots-1:0] mark_close_new,
    input gen_t [NumSlots-1:0] gen,

    // hand-over to the acm
    input  logic                      busy,
    output logic                      handover,
    output logic                      half,
    output snap_tags_t                tags,
    output logic       [NumSlots-1:0] carried_start,
    output logic       [NumSlots-1:0] carried_close,
    output logic                      overrun,

    // blank decisions, each for the snapshot whose beat 3 set its slot's valid bit
    output logic  capture,
    output logic  capture_half,
    input  logic  decision,
    input  logic  decision_half,
    input  slot_t decision_slot,
    input  logic  decision_blanked,

    // acm read port into its half
    input  logic       rd_en,
    input  slot_t      rd_slot,
    input  beat_t      rd_beat,
    output beat_data_t rd_data
);

  localparam int unsigned NumHalves = 2;
  localparam int unsigned SnapDepth = NumSlots * BeatsPerChannel;
  localparam int unsigned SnapAddrWidth = $clog2(SnapDepth);
  localparam int unsigned SnapWidth = $bits(beat_data_t);
  localparam beat_t LastBeat = beat_t'(BeatsPerChannel - 1);

  typedef enum logic [1:0] {
    CapIdle,
    CapRun,
    CapDone
  } cap_state_e;

  typedef struct packed {
    slot_t slot;
    beat_t beat;
  } snap_addr_t;

  cap_state_e state_q;
  cap_state_e state_next;
  logic cap_half_q;
  logic cap_half_next;
  logic start_next;
  logic handover_next;
  logic overrun_next;
  logic write_next;

  logic start_q;
  logic marks_q;
  logic handed_q;
  logic write_q;
  logic handover_q;
  logic half_q;
  logic overrun_q;

  snap_tags_t tags_q[NumHalves];
  snap_tags_t tags_next[NumHalves];
  logic write;

  logic [NumHalves-1:0] ram_en;
  logic [NumHalves-1:0] ram_we;
  snap_addr_t write_addr;
  snap_addr_t read_addr;
  snap_addr_t [NumHalves-1:0] ram_addr;
  beat_data_t [NumHalves-1:0] ram_rdata;
  logic rd_q;
  logic rd_half_q;

  // capture state
  always_comb begin
    state_next = state_q;
    cap_half_next = cap_half_q;
    start_next = 1'b0;
    handover_next = 1'b0;
    overrun_next = 1'b0;
    if (boundary) begin
      if (state_q != CapDone) begin
        // an aborted capture restarts in the same half
        state_next = CapRun;
        start_next = 1'b1;
      end else if (busy) begin
        overrun_next = 1'b1;
      end else begin
        state_next = CapRun;
        cap_half_next = !cap_half_q;
        start_next = 1'b1;
        handover_next = 1'b1;
      end
    end else if (discard) begin
      if (state_q == CapRun) begin
        state_next = CapIdle;
      end
    end else if (last && (state_q == CapRun)) begin
      state_next = CapDone;
    end
    write_next = present && (boundary ? start_next : (state_q == CapRun));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q    <= CapIdle;
      cap_half_q <= 1'b0;
      start_q    <= 1'b0;
      marks_q    <= 1'b0;
      handed_q   <= 1'b0;
      write_q    <= 1'b0;
      handover_q <= 1'b0;
      half_q     <= 1'b0;
      overrun_q  <= 1'b0;
    end else begin
      state_q    <= state_next;
      cap_half_q <= cap_half_next;
      start_q    <= start_next;
      marks_q    <= start_q;
      handed_q   <= handover_q;
      write_q    <= write_next;
      handover_q <= handover_next;
      overrun_q  <= overrun_next;
      if (handover_next) begin
        half_q <= cap_half_q;
      end
    end
  end

  // tags
  // Marks are sampled in the cycle after the boundary so that sched can
  // answer mark.boundary with a registered update. Marks carried by the half
  // handed over at that boundary may still be shown then, so they are masked,
  // but a mark that sched set again at that boundary is kept for the new half.
  logic [NumSlots-1:0] carry_mask_start;
  logic [NumSlots-1:0] carry_mask_close;

  assign write = write_q && slot_hit;
  assign capture = write && (beat_index == LastBeat);
  assign capture_half = cap_half_q;

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      carried_start[s] = tags_q[half_q][s].start;
      carried_close[s] = tags_q[half_q][s].close;
    end
    carry_mask_start = handed_q ? (carried_start & ~mark_start_new) : '0;
    carry_mask_close = handed_q ? (carried_close & ~mark_close_new) : '0;
  end

  always_comb begin
    tags_next = tags_q;

    // blank decision
    // A decision whose slot is no longer valid in its half belongs to a capture that
    // restarted after that snapshot's beat 3, so it is dropped. It is applied ahead of
    // the clear below, so a capture that begins in the same cycle also drops it.
    if (decision && tags_q[decision_half][decision_slot].valid) begin
      tags_next[decision_half][decision_slot].blanked = decision_blanked;
    end

    for (int s = 0; s < NumSlots; s++) begin
      if (start_q) begin
        tags_next[cap_half_q][s].valid   = 1'b0;
        tags_next[cap_half_q][s].clipped = 1'b0;
        tags_next[cap_half_q][s].blanked = 1'b0;
      end
      if (marks_q) begin
        tags_next[cap_half_q][s].start = mark_start[s] && !carry_mask_start[s];
        tags_next[cap_half_q][s].close = mark_close[s] && !carry_mask_close[s];
        tags_next[cap_half_q][s].gen   = gen[s];
      end
    end
    if (write && (|beat_clip)) begin
      tags_next[cap_half_q][slot].clipped = 1'b1;
    end
    if (capture) begin
      tags_next[cap_half_q][slot].valid = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tags_q <= '{default: '0};
    end else begin
      tags_q <= tags_next;
    end
  end

  assign tags = tags_q[half_q];

  // snapshot halves
  assign write_addr.slot = slot;
  assign write_addr.beat = beat_index;
  assign read_addr.slot = rd_slot;
  assign read_addr.beat = rd_beat;

  // The acm reads only the half it holds and capture never writes that
  // half, so the write priority below never drops a read in practice.
  always_comb begin
    for (int h = 0; h < NumHalves; h++) begin
      ram_we[h]   = write && (cap_half_q == 1'(h));
      ram_en[h]   = ram_we[h] || (rd_en && (half_q == 1'(h)));
      ram_addr[h] = ram_we[h] ? write_addr : read_addr;
    end
  end

  for (genvar h = 0; h < NumHalves; h++) begin : g_half
    qh_ram_1rw #(
        .Width(SnapWidth),
        .Depth(SnapDepth)
    ) u_ram (
        .clk  (clk),
        .en   (ram_en[h]),
        .we   (ram_we[h]),
        .addr (SnapAddrWidth'(ram_addr[h])),
        .wdata(beat_data),
        .rdata(ram_rdata[h])
    );
  end

  // read data register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_q      <= 1'b0;
      rd_half_q <= 1'b0;
    end else begin
      rd_q      <= rd_en;
      rd_half_q <= half_q;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_q) begin
      rd_data <= ram_rdata[rd_half_q];
    end
  end

  assign handover = handover_q;
  assign half     = half_q;
  assign overrun  = overrun_q;

endmodule
