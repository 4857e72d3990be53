package qh_regs_pkg;

  // word index inside the 4 KB register page
  localparam int unsigned RegWordWidth = 10;
  typedef logic [RegWordWidth-1:0] reg_word_t;

  // identification and schedule
  localparam reg_word_t WordId = 10'h000;
  localparam reg_word_t WordVersion = 10'h001;
  localparam reg_word_t WordControl = 10'h002;
  localparam reg_word_t WordStatus = 10'h003;
  localparam reg_word_t WordNint = 10'h004;
  localparam reg_word_t WordClipLimit = 10'h005;
  localparam reg_word_t WordStaleLimit = 10'h006;

  // interrupts
  localparam reg_word_t WordIrqStatus = 10'h008;
  localparam reg_word_t WordIrqEnable = 10'h009;
  localparam reg_word_t WordStaleSlots = 10'h00a;

  // solver parameters
  localparam reg_word_t WordSolverColumns = 10'h010;
  localparam reg_word_t WordSolverMaxIter = 10'h011;
  localparam reg_word_t WordSolverTolerance = 10'h012;
  localparam reg_word_t WordSolverCollapse = 10'h013;
  localparam reg_word_t WordSolverAlpha = 10'h014;

  // pulse blanking
  localparam reg_word_t WordBlankControl = 10'h018;
  localparam reg_word_t WordBlankRun = 10'h019;
  localparam reg_word_t WordBlankFloor = 10'h01a;
  localparam reg_word_t WordBlankLimit = 10'h01b;

  // slot table
  localparam reg_word_t WordTableWrite = 10'h020;
  localparam reg_word_t WordTableCommit = 10'h021;
  localparam reg_word_t WordTableStatus = 10'h022;
  localparam reg_word_t WordTableReadSelect = 10'h023;
  localparam reg_word_t WordTableRead = 10'h024;

  // arrays of 32 words, selected by the upper five index bits
  localparam logic [4:0] GroupClipCount = 5'h02;
  localparam logic [4:0] GroupCounter = 5'h04;
  localparam logic [4:0] GroupSlotStatus = 5'h06;
  localparam logic [4:0] GroupSlotResult = 5'h07;

  // descriptor ring and export
  localparam reg_word_t WordRingBaseLo = 10'h100;
  localparam reg_word_t WordRingBaseHi = 10'h101;
  localparam reg_word_t WordRingSize = 10'h102;
  localparam reg_word_t WordRingTail = 10'h103;
  localparam reg_word_t WordRingHead = 10'h104;
  localparam reg_word_t WordRingControl = 10'h105;
  localparam reg_word_t WordRingStatus = 10'h106;
  localparam reg_word_t WordExportBaseLo = 10'h108;
  localparam reg_word_t WordExportBaseHi = 10'h109;
  localparam reg_word_t WordExportEnable = 10'h10a;
  localparam reg_word_t WordExportPeriod = 10'h10b;
  localparam reg_word_t WordAwTimeout = 10'h10c;

  // statistics records
  localparam reg_word_t WordStatsBaseLo = 10'h110;
  localparam reg_word_t WordStatsBaseHi = 10'h111;
  localparam reg_word_t WordStatsPeriod = 10'h112;

  // identification values
  localparam logic [31:0] IdValue = 32'h5148_5246;
  localparam logic [31:0] VersionValue = 32'h0001_0000;

  // reset values
  localparam int unsigned NintReset = 1024;
  localparam int unsigned NintMin = 1024;
  localparam int unsigned NintMax = 16384;
  localparam int unsigned ClipLimitReset = 32'h7fff;
  localparam int unsigned ColumnsReset = 4;
  localparam int unsigned MaxIterReset = 8;
  localparam int unsigned AwTimeoutReset = 1024;
  localparam int unsigned BlankRunReset = 8;
  localparam int unsigned BlankLimitReset = 32'h7fff;

  // BLANK_CONTROL
  typedef struct packed {
    logic [3:0] reserved_high;
    logic [qh_pkg::BlankHoldWidth-1:0] hold;
    logic [3:0] reserved_middle;
    logic [qh_pkg::BlankShiftWidth-1:0] shift;
    logic [qh_pkg::BlankThresholdWidth-1:0] threshold;
    logic [6:0] reserved_low;
    logic enable;
  } blank_control_t;

  localparam blank_control_t BlankControlReset = 32'h010a_8000;

  // interrupt bits
  typedef enum int unsigned {
    IrqRingError = 0,
    IrqWriteError = 1,
    IrqStale = 2,
    IrqDrop = 3,
    IrqFrameError = 4,
    IrqSolveDone = 5,
    IrqWindowTimeout = 6
  } irq_bit_e;
  localparam int unsigned NumIrqs = 7;

  // event counters, in address order
  typedef enum logic [4:0] {
    CntFrameEarlySos = 5'd0,
    CntFrameMissingSos = 5'd1,
    CntFrameChannel = 5'd2,
    CntAcmOverrun = 5'd3,
    CntSpectraDropped = 5'd4,
    CntSpectraAborted = 5'd5,
    CntSpectraSent = 5'd6,
    CntCommitsApplied = 5'd7,
    CntCommitsDiscarded = 5'd8,
    CntOutcomeSolved = 5'd9,
    CntOutcomeUnmapped = 5'd10,
    CntOutcomeShort = 5'd11,
    CntOutcomeClipped = 5'd12,
    CntOutcomeOverrun = 5'd13,
    CntSaturations = 5'd14,
    CntExportDone = 5'd15,
    CntExportSkipped = 5'd16,
    CntExportTruncated = 5'd17,
    CntWriteErrors = 5'd18,
    CntRingErrors = 5'd19,
    CntWeightGroups = 5'd20,
    CntSolvesDone = 5'd21,
    CntStaleEvents = 5'd22,
    CntStatsDone = 5'd23,
    CntStatsSkipped = 5'd24,
    CntBlanked = 5'd25,
    CntBlankReseeds = 5'd26,
    CntOutcomeBlanked = 5'd27
  } counter_e;
  localparam int unsigned NumCounters = 28;

  // the statistics record keeps the blanking counters apart, after the slots
  localparam int unsigned StatsFirstCounters = 32'(CntBlanked);
  localparam int unsigned BlankCounters = NumCounters - StatsFirstCounters;

  // last solve of a slot
  typedef struct packed {
    logic valid;
    logic [qh_pkg::MaxRank-1:0] kept;
    logic [7:0] iterations;
    qh_pkg::rank_t rank;
  } slot_result_t;

  // SLOT_RESULT as read
  function automatic logic [31:0] slot_result_word(slot_result_t result);
    return {result.valid, 11'd0, result.kept, result.iterations, 5'd0, result.rank};
  endfunction

  // a stored eigenvalue keeps only the binary32 bits that a float mantissa can fill
  localparam int unsigned StoredFracWidth = 17;
  localparam int unsigned StoredValueWidth = 1 + qh_pkg::Binary32ExpWidth + StoredFracWidth;
  typedef logic [StoredValueWidth-1:0] stored_value_t;

  // solve results are held in banks of slots, each laid out on its own
  localparam int unsigned ResultBanks = 2;
  localparam int unsigned BankSlots = qh_pkg::NumSlots / ResultBanks;
  localparam int unsigned BankSlotWidth = $clog2(BankSlots);

  // statistics period in spectra
  localparam int unsigned StatsPeriodWidth = 16;

  // saturation events can arrive several at a time
  localparam int unsigned SatCountWidth = 4;

  // a memory-window read that has waited this many cycles is answered with SLVERR
  localparam int unsigned WindowWaitLimit = 512;
  localparam int unsigned WindowTimerWidth = 10;

endpackage
