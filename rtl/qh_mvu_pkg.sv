package qh_mvu_pkg;
  import qh_pkg::*;

  // lanes and vector layout
  localparam int unsigned NumLanes = 2;
  localparam int unsigned ElemPairs = NumInputs / NumLanes;
  localparam int unsigned ChunkPairs = VecDataLen / NumLanes;
  localparam int unsigned GroupLen = 4;
  localparam int unsigned PairWidth = $clog2(ElemPairs);
  localparam int unsigned TagWidth = 2;

  // lane multipliers
  localparam int unsigned ProductWidth = 2 * MantWidth;
  localparam int unsigned BoothDigits = MantWidth / 2;

  // fixed product shifts
  localparam int unsigned MatvecShift = 6;
  localparam int unsigned DotShift = 8;
  localparam int unsigned VecFracBits = 16;
  localparam int unsigned XmqDataShift = 8;

  // matvec element normalization
  localparam int unsigned MagWidth = 6;
  localparam int unsigned ElemShiftWidth = 4;
  localparam int unsigned ZeroHeadroom = 1;
  localparam int unsigned ColumnTop = MantWidth - 1 - ZeroHeadroom;

  // triangle prefetch
  localparam int unsigned EntryFifoDepth = 5;
  localparam int unsigned TriIndexWidth = $clog2(TriEntries);
  localparam int unsigned TriLaneWidth = $clog2(TriRowEntries);

  // issue, five lane stages, result
  localparam int unsigned LaneLatency = 5;
  localparam int unsigned MetaStages = LaneLatency + 1;

  typedef enum logic [1:0] {
    SrcAEntry = 2'd0,
    SrcAV = 2'd1,
    SrcAZ = 2'd2,
    SrcAScalar = 2'd3
  } src_a_e;

  typedef enum logic [1:0] {
    SrcBV = 2'd0,
    SrcBZ = 2'd1,
    SrcBData = 2'd2,
    SrcBScalarRe = 2'd3
  } src_b_e;

  typedef enum logic [1:0] {
    SrcCZero = 2'd0,
    SrcCZ = 2'd1,
    SrcCData = 2'd2
  } src_c_e;

  // shared lane control
  typedef struct packed {
    logic valid;
    logic conj;
    logic accumulate;
    logic [VecShiftWidth-1:0] shift;
    logic [TagWidth-1:0] tag;
    logic first;
  } lane_ctl_t;

  // metadata beside the lanes
  typedef struct packed {
    logic valid;
    vec_op_e op;
    logic port;
    logic last;
    logic final_op;
    logic [VecColWidth-1:0] col;
    logic [VecElemWidth-1:0] elem;
    logic [TagWidth-1:0] tag;
  } uop_meta_t;

  typedef struct packed {
    logic  conj;
    mant_t value;
  } tri_entry_t;

  typedef logic [VecCols-1:0] col_mask_t;

endpackage
