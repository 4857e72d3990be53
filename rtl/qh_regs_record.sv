module qh_regs_record
  import qh_pkg::*;
  import qh_regs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // period and the boundaries it counts
    input  logic [StatsPeriodWidth-1:0] period,
    input  logic                        period_written,
    input  logic                        boundary,
    input  logic                        busy,
    output logic                        due,
    output logic                        capture,

    // beat read from the writer
    input  stats_beat_t                    rd_beat,
    output logic        [AxiDataWidth-1:0] rd_data,

    // captured sources
    output logic  [             3:0] pair,
    output slot_t                    slot,
    output logic  [             1:0] part,
    input  logic  [AxiDataWidth-1:0] counter_data,
    input  logic  [AxiDataWidth-1:0] clip_data,
    input  logic  [AxiDataWidth-1:0] result_data [ResultBanks],
    input  logic  [            31:0] status_word,
    input  logic  [            31:0] spectrum
);

  typedef enum logic [2:0] {
    SectionHeader,
    SectionCounters,
    SectionClips,
    SectionSlots,
    SectionStatus
  } section_e;

  // Count boundaries from the cycle after the write, because a boundary
  // reaches this unit one cycle after the port accepts its sos beat.
  logic                        reload_q;
  logic [StatsPeriodWidth-1:0] left_q;
  logic [StatsPeriodWidth-1:0] left_now;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reload_q <= 1'b0;
    end else begin
      reload_q <= period_written;
    end
  end

  assign left_now = reload_q ? period : left_q;
  assign due = boundary && period != '0 && left_now == StatsPeriodWidth'(1);
  assign capture = due && !busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      left_q <= '0;
    end else if (boundary) begin
      left_q <= left_now == StatsPeriodWidth'(1) ? period : left_now - 1'b1;
    end else begin
      left_q <= left_now;
    end
  end

  // decode, then read the captured copies
  localparam int unsigned SlotSpan = NumSlots * StatsSlotBeats;
  localparam int unsigned FirstCounterPairs = StatsClipBeat - StatsCounterBeat;
  localparam int unsigned BlankCounterBeat = StatsSlotBeat + SlotSpan;

  section_e section;
  logic [SlotWidth+1:0] offset;

  always_comb begin
    offset = '0;
    if (rd_beat == '0) begin
      section = SectionHeader;
    end else if (rd_beat < stats_beat_t'(StatsClipBeat)) begin
      section = SectionCounters;
      offset  = (SlotWidth + 2)'(rd_beat - stats_beat_t'(StatsCounterBeat));
    end else if (rd_beat < stats_beat_t'(StatsSlotBeat)) begin
      section = SectionClips;
      offset  = (SlotWidth + 2)'(rd_beat - stats_beat_t'(StatsClipBeat));
    end else if (rd_beat < stats_beat_t'(BlankCounterBeat)) begin
      section = SectionSlots;
      offset  = (SlotWidth + 2)'(rd_beat - stats_beat_t'(StatsSlotBeat));
    end else if (rd_beat < stats_beat_t'(StatsBeats - 1)) begin
      section = SectionCounters;
      offset  = (SlotWidth + 2)'(rd_beat - stats_beat_t'(BlankCounterBeat - FirstCounterPairs));
    end else begin
      section = SectionStatus;
    end
  end

  section_e section_q;
  logic [AxiDataWidth-1:0] slot_data;

  always_ff @(posedge clk) begin
    section_q <= section;
    pair      <= offset[3:0];
    slot      <= offset[2+:SlotWidth];
    part      <= offset[1:0];
  end

  assign slot_data = result_data[slot[SlotWidth-1:BankSlotWidth]];

  always_ff @(posedge clk) begin
    unique case (section_q)
      SectionHeader: rd_data <= {spectrum, 8'd0, 8'(StatsFormat), 16'd0};
      SectionCounters: rd_data <= counter_data;
      SectionClips: rd_data <= clip_data;
      SectionSlots: rd_data <= part == 2'd0 ? {slot_data[63:32], status_word} : slot_data;
      default: rd_data <= '0;
    endcase
  end

endmodule
