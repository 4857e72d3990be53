package qh_pkg;

  // array geometry
  localparam int unsigned NumInputs = 32;
  localparam int unsigned NumBeams = 8;
  localparam int unsigned NumChannels = 256;
  localparam int unsigned NumSlots = 32;
  localparam int unsigned InputsPerBeat = 8;
  localparam int unsigned BeatsPerChannel = 4;
  localparam int unsigned BeatsPerSpectrum = NumChannels * BeatsPerChannel;
  localparam int unsigned WeightsPerRow = NumBeams * InputsPerBeat;
  localparam int unsigned MaxRank = 4;

  // covariance upper triangle
  localparam int unsigned TriEntries = NumInputs * (NumInputs + 1) / 2;
  localparam int unsigned TriRowEntries = 16;
  localparam int unsigned TriRows = TriEntries / TriRowEntries;

  // number formats
  localparam int unsigned SampleWidth = 8;
  localparam int unsigned WeightWidth = 12;
  localparam int unsigned BeamWidth = 16;
  localparam int unsigned BeamAccWidth = 26;
  localparam int unsigned ShiftWidth = 4;
  localparam int unsigned CovWidth = 32;
  localparam int unsigned MantWidth = 18;
  localparam int unsigned WarmWidth = 16;
  localparam int unsigned ExpWidth = 6;

  // counts and identifiers
  localparam int unsigned ChannelWidth = $clog2(NumChannels);
  localparam int unsigned SlotWidth = $clog2(NumSlots);
  localparam int unsigned BeatWidth = $clog2(BeatsPerChannel);
  localparam int unsigned TriRowWidth = $clog2(TriRows);
  localparam int unsigned GenWidth = 8;
  localparam int unsigned NintWidth = 15;
  localparam int unsigned SnapCountWidth = 15;
  localparam int unsigned CountWidth = 32;
  localparam int unsigned RankWidth = 3;

  // pulse blanking
  localparam int unsigned PowerWidth = 21;
  localparam int unsigned BlankFracWidth = 15;
  localparam int unsigned BlankMeanWidth = PowerWidth + BlankFracWidth;
  localparam int unsigned BlankKeptWidth = 16;
  localparam int unsigned BlankKeptMax = 1 << 15;
  localparam int unsigned BlankThresholdWidth = 8;
  localparam int unsigned BlankThresholdFrac = 4;
  localparam int unsigned BlankShiftWidth = 4;
  localparam int unsigned BlankHoldWidth = 4;
  localparam int unsigned BlankRunWidth = 8;

  // external buses
  localparam int unsigned AxisInDataWidth = InputsPerBeat * 2 * SampleWidth;
  localparam int unsigned AxisInUserWidth = 1 + ChannelWidth;
  localparam int unsigned AxisOutDataWidth = 64;
  localparam int unsigned AxisOutUserWidth = 2;
  localparam int unsigned AxilAddrWidth = 20;
  localparam int unsigned AxilDataWidth = 32;
  localparam int unsigned AxiAddrWidth = 40;
  localparam int unsigned AxiDataWidth = 64;
  localparam int unsigned AxiIdWidth = 4;
  localparam int unsigned AxiMaxBurst = 16;

  // host read windows
  localparam int unsigned WstoreHostAddrWidth = 17;
  localparam int unsigned QstoreHostAddrWidth = 12;

  // output fifo and admission
  localparam int unsigned OutFifoDepth = 1536;
  localparam int unsigned OutBeatsPerSpectrum = NumChannels * NumBeams / 2;

  // read latencies, request to data
  localparam int unsigned WeightReadLatency = 3;
  localparam int unsigned SnapReadLatency = 2;
  localparam int unsigned AccReadLatency = 2;
  localparam int unsigned TriReadLatency = 2;
  localparam int unsigned StatsReadLatency = 2;

  typedef logic [ChannelWidth-1:0] channel_t;
  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [BeatWidth-1:0] beat_t;
  typedef logic [GenWidth-1:0] gen_t;
  typedef logic [TriRowWidth-1:0] tri_row_idx_t;
  typedef logic [NintWidth-1:0] nint_t;
  typedef logic [SnapCountWidth-1:0] snap_count_t;
  typedef logic [ShiftWidth-1:0] shift_t;
  typedef logic [RankWidth-1:0] rank_t;
  typedef logic [PowerWidth-1:0] power_t;

  typedef struct packed {
    logic signed [SampleWidth-1:0] im;
    logic signed [SampleWidth-1:0] re;
  } sample_t;

  typedef struct packed {
    logic signed [WeightWidth-1:0] im;
    logic signed [WeightWidth-1:0] re;
  } weight_t;

  typedef struct packed {
    logic signed [BeamWidth-1:0] im;
    logic signed [BeamWidth-1:0] re;
  } beam_t;

  typedef struct packed {
    logic signed [CovWidth-1:0] im;
    logic signed [CovWidth-1:0] re;
  } cov_t;

  typedef struct packed {
    logic signed [MantWidth-1:0] im;
    logic signed [MantWidth-1:0] re;
  } mant_t;

  typedef struct packed {
    logic signed [WarmWidth-1:0] im;
    logic signed [WarmWidth-1:0] re;
  } warm_t;

  // sample j at [16j+15:16j]
  typedef sample_t [InputsPerBeat-1:0] beat_data_t;

  // weight of beam b for input j of the beat at index b*8 + j
  typedef weight_t [WeightsPerRow-1:0] weight_row_t;

  // beam b shift at [4b+3:4b]
  typedef shift_t [NumBeams-1:0] shift_word_t;

  // weight store projector lock
  typedef enum logic [1:0] {
    LockIdle,
    LockRead,
    LockHeld
  } wstore_lock_e;

  typedef cov_t [TriRowEntries-1:0] acc_row_t;
  typedef mant_t [TriRowEntries-1:0] tri_row_t;

  // snapshot half tags
  typedef struct packed {
    logic valid;
    logic clipped;
    logic blanked;
    logic start;
    logic close;
    gen_t gen;
  } snap_tag_t;

  typedef snap_tag_t [NumSlots-1:0] snap_tags_t;

  // window close report
  typedef struct packed {
    slot_t slot;
    gen_t gen;
    snap_count_t snap_count;
    snap_count_t clip_count;
    snap_count_t blank_count;
    logic [CovWidth-1:0] mag_or;
  } close_info_t;

  // blanking parameters, sampled per spectrum
  typedef struct packed {
    logic enable;
    logic [BlankThresholdWidth-1:0] threshold;
    logic [BlankShiftWidth-1:0] shift;
    logic [BlankHoldWidth-1:0] hold;
    logic [BlankRunWidth-1:0] run_limit;
    power_t floor;
  } blank_cfg_t;

  // solver parameters per solve
  typedef struct packed {
    logic [RankWidth-1:0] columns;
    logic [7:0] max_iter;
    logic [15:0] tolerance;
    logic [15:0] collapse;
    logic [15:0] alpha;
  } solver_cfg_t;

  // solve job
  typedef struct packed {
    slot_t slot;
    gen_t gen;
    channel_t channel;
    logic loaded;
    solver_cfg_t cfg;
  } solve_job_t;

  // framing error kinds
  typedef enum logic [1:0] {
    FrameErrNone = 2'd0,
    FrameErrEarlySos = 2'd1,
    FrameErrMissingSos = 2'd2,
    FrameErrChannel = 2'd3
  } frame_err_e;

  // window close outcomes
  typedef enum logic [2:0] {
    OutcomeSolved = 3'd0,
    OutcomeUnmapped = 3'd1,
    OutcomeShort = 3'd2,
    OutcomeClipped = 3'd3,
    OutcomeOverrun = 3'd4,
    OutcomeBlanked = 3'd5
  } outcome_e;

  // row-major upper-triangle index
  function automatic int unsigned tri_index(int unsigned i, int unsigned j);
    return (i * (2 * NumInputs + 1 - i)) / 2 + (j - i);
  endfunction

  // vector engine commands and results

  localparam int unsigned VecCols = MaxRank;
  localparam int unsigned VecColWidth = $clog2(VecCols);
  localparam int unsigned VecElemWidth = $clog2(NumInputs);
  localparam int unsigned VecDataLen = InputsPerBeat;
  localparam int unsigned VecChunkWidth = 3;
  localparam int unsigned VecAccWidth = 32;
  localparam int unsigned VecShiftWidth = 5;
  localparam int unsigned VecExpWidth = 7;

  // warm-start store words at {slot, column, element / 4}, each holding four
  // elements of 16+16
  localparam int unsigned QstoreDepth = NumSlots * MaxRank * NumInputs / 4;
  localparam int unsigned QstoreAddrWidth = $clog2(QstoreDepth);
  localparam int unsigned QstoreWordWidth = 4 * 2 * WarmWidth;

  typedef enum logic [2:0] {
    VecMatvec = 3'd0,
    VecDot = 3'd1,
    VecAxpy = 3'd2,
    VecScale = 3'd3,
    VecXmq = 3'd4,
    VecLoad = 3'd5,
    VecRead = 3'd6
  } vec_op_e;

  typedef struct packed {
    logic signed [VecAccWidth-1:0] im;
    logic signed [VecAccWidth-1:0] re;
  } vec_acc_t;

  // vector engine command
  typedef struct packed {
    vec_op_e op;
    logic [VecCols-1:0] mask;
    logic [VecCols-1:0] x_in_z;
    logic [VecCols-1:0][VecColWidth-1:0] x_col;
    logic [VecCols-1:0][VecColWidth-1:0] y_col;
    logic ext;
    logic to_z;
    logic [VecChunkWidth-1:0] chunk;
    mant_t [VecCols-1:0] scalar;
    logic [VecCols-1:0][VecShiftWidth-1:0] shift;
    mant_t [VecDataLen-1:0] data;
  } vec_cmd_t;

  typedef struct packed {
    vec_acc_t [VecDataLen-1:0] value;
    logic [VecCols-1:0][VecExpWidth-1:0] exponent;
    logic [VecCols-1:0] zero;
  } vec_rsp_t;

  // 64-bit statistics record beats
  localparam int unsigned StatsBeats = 161;
  localparam int unsigned StatsBeatWidth = $clog2(StatsBeats);
  localparam int unsigned StatsCounterBeat = 1;
  localparam int unsigned StatsClipBeat = 14;
  localparam int unsigned StatsSlotBeat = 30;
  localparam int unsigned StatsSlotBeats = 4;
  localparam int unsigned StatsFormat = 2;
  localparam int unsigned StatsValues = MaxRank + 1;

  typedef logic [StatsBeatWidth-1:0] stats_beat_t;

  // ieee 754 binary32
  localparam int unsigned Binary32ExpWidth = 8;
  localparam int unsigned Binary32FracWidth = 23;
  localparam int unsigned Binary32Bias = 127;

  typedef struct packed {
    logic sign;
    logic [Binary32ExpWidth-1:0] exp;
    logic [Binary32FracWidth-1:0] frac;
  } binary32_t;

  // magnitude bits beside the sign, the smallest n with -2^n <= x < 2^n for both parts
  localparam int unsigned VecMagWidth = 6;

  function automatic logic [VecMagWidth-1:0] vec_magnitude_bits(vec_acc_t value);
    logic [VecAccWidth-1:0] folded;
    logic [VecMagWidth-1:0] bits;
    folded = (value.re[VecAccWidth-1] ? ~value.re : value.re) | (value.im[VecAccWidth-1] ? ~value.im : value.im);
    bits = '0;
    for (int b = 0; b < VecAccWidth; b++) begin
      if (folded[b]) begin
        bits = VecMagWidth'(b + 1);
      end
    end
    return bits;
  endfunction

endpackage
