package qh_bf_pkg;
  import qh_pkg::*;

  // datapath widths
  localparam int unsigned SampleTermWidth = SampleWidth + 1;
  localparam int unsigned WeightDiffWidth = WeightWidth + 1;
  localparam int unsigned ProductWidth = SampleWidth + WeightWidth + 1;
  localparam int unsigned LaneWidth = ProductWidth + 1;
  localparam int unsigned TreeLevels = $clog2(InputsPerBeat);
  localparam int unsigned BeatSumWidth = LaneWidth + TreeLevels;
  localparam int unsigned PairsPerChannel = NumBeams / 2;

  // stages from the beat
  localparam int unsigned RowStage = WeightReadLatency + 1;
  localparam int unsigned OperandStage = RowStage + 1;
  localparam int unsigned LaneLatency = 2;
  localparam int unsigned ArrayLatency = OperandStage + LaneLatency + TreeLevels;
  localparam int unsigned PairLatency = ArrayLatency + 2;
  localparam int unsigned AbortDelay = PairLatency + BeatsPerChannel - 1;

  // fifo admission and read-side framing
  localparam int unsigned FifoCountWidth = $clog2(OutFifoDepth + 1);
  localparam int unsigned AdmitLimit = OutFifoDepth - OutBeatsPerSpectrum;
  localparam int unsigned OutIndexWidth = $clog2(OutBeatsPerSpectrum);
  localparam int unsigned PairIndexWidth = $clog2(PairsPerChannel);

  // admission needs count + hold <= AdmitLimit, and every spectrum in the fifo
  // except the oldest is then whole and at least one channel long, which leaves
  // at most 129 spectra with a beat in the fifo
  localparam int unsigned MarkDepth = (AdmitLimit - 1) / PairsPerChannel + 2;
  localparam int unsigned MarkCountWidth = $clog2(MarkDepth + 1);

  // output tuser bits
  localparam int unsigned UserDrop = 0;
  localparam int unsigned UserError = 1;

  typedef struct packed {
    logic signed [LaneWidth-1:0] im;
    logic signed [LaneWidth-1:0] re;
  } lane_sum_t;

  typedef struct packed {
    logic signed [BeatSumWidth-1:0] im;
    logic signed [BeatSumWidth-1:0] re;
  } beat_sum_t;

  typedef struct packed {
    logic signed [BeamAccWidth-1:0] im;
    logic signed [BeamAccWidth-1:0] re;
  } beam_acc_t;

  // array beat tag
  typedef struct packed {
    beat_t beat;
    logic  first;
    logic  last;
  } beat_tag_t;

  // output beat before the hold
  typedef struct packed {
    logic first;
    logic last;
    logic [AxisOutDataWidth-1:0] data;
  } out_beat_t;

  // spectrum end and drop flag
  typedef struct packed {
    logic drop;
    channel_t last_channel;
  } out_mark_t;

  typedef enum logic [1:0] {
    SpecIdle,
    SpecAdmitted,
    SpecRefused
  } spec_e;

endpackage
