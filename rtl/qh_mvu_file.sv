module qh_mvu_file
  import qh_pkg::*;
  import qh_mvu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // element pair reads for the lanes
    input  logic  [ VecColWidth-1:0] v_col,
    input  logic  [VecElemWidth-1:0] v_elem,
    output mant_t [    NumLanes-1:0] v_data,
    input  logic  [ VecColWidth-1:0] z_col,
    input  logic  [VecElemWidth-1:0] z_elem,
    output mant_t [    NumLanes-1:0] z_data,

    // four elements of a v column
    input  logic  [  VecColWidth-1:0] group_col,
    input  logic  [VecChunkWidth-1:0] group_index,
    output mant_t [     GroupLen-1:0] group_data,

    // load of four elements
    input logic                      load_en,
    input logic                      load_to_z,
    input logic  [  VecColWidth-1:0] load_col,
    input logic  [VecChunkWidth-1:0] load_group,
    input mant_t [     GroupLen-1:0] load_data,

    // results of axpy (z) and scale (v)
    input logic                    pair_en,
    input logic                    pair_to_z,
    input logic  [VecColWidth-1:0] pair_col,
    input logic  [  PairWidth-1:0] pair_index,
    input mant_t [   NumLanes-1:0] pair_data,

    // matvec results, one element at a time
    input logic                           mv_start,
    input col_mask_t                      mv_mask,
    input logic                           norm_en,
    input logic      [   VecColWidth-1:0] norm_col,
    input logic      [  VecElemWidth-1:0] norm_row,
    input mant_t                          norm_mant,
    input logic      [ElemShiftWidth-1:0] norm_shift,
    input logic      [      MagWidth-1:0] norm_mag,

    // renormalization reads the pair at z_col, z_elem
    input  logic                             renorm_en,
    output logic                             renorm_busy,
    output logic [VecCols-1:0][MagWidth-1:0] column_mag
);

  localparam int unsigned DiffWidth = MagWidth + 2;
  localparam int unsigned KeepWidth = MantWidth + 1;
  localparam logic signed [DiffWidth-1:0] ColumnTopMag = DiffWidth'(ColumnTop);
  localparam logic signed [KeepWidth:0] RoundOne = 1;

  typedef logic signed [DiffWidth-1:0] diff_t;
  typedef logic signed [MantWidth-1:0] part_t;
  typedef logic signed [KeepWidth-1:0] keep_t;

  // one element's move from its own shift to the column's
  typedef struct packed {
    logic  round;
    keep_t re;
    keep_t im;
  } moved_t;

  function automatic moved_t move(mant_t value, diff_t diff);
    moved_t result;
    result.round = diff > 0;
    if (diff > 0) begin
      result.re = keep_t'(value.re) >>> (diff - 1);
      result.im = keep_t'(value.im) >>> (diff - 1);
    end else begin
      result.re = keep_t'(value.re) <<< (-diff);
      result.im = keep_t'(value.im) <<< (-diff);
    end
    return result;
  endfunction

  function automatic part_t settle(keep_t value, logic round);
    return part_t'(round ? ((KeepWidth + 1)'(value) + RoundOne) >>> 1 : (KeepWidth + 1)'(value));
  endfunction

  mant_t v_q[VecCols][NumInputs];
  mant_t z_q[VecCols][NumInputs];
  logic [ElemShiftWidth-1:0] shift_q[VecCols][NumInputs];
  logic [VecCols-1:0][MagWidth-1:0] mag_q;

  logic renorm1_q;
  logic renorm2_q;
  logic [VecColWidth-1:0] renorm_col1_q;
  logic [VecColWidth-1:0] renorm_col2_q;
  logic [PairWidth-1:0] renorm_pair1_q;
  logic [PairWidth-1:0] renorm_pair2_q;
  mant_t [NumLanes-1:0] renorm_data1_q;
  diff_t [NumLanes-1:0] diff1_q;
  moved_t [NumLanes-1:0] moved2_q;
  mant_t [NumLanes-1:0] settled;
  diff_t [NumLanes-1:0] diff;

  // reads
  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_read
    assign v_data[lane] = v_q[v_col][v_elem|VecElemWidth'(lane)];
    assign z_data[lane] = z_q[z_col][z_elem|VecElemWidth'(lane)];
  end

  for (genvar k = 0; k < GroupLen; k++) begin : g_group
    assign group_data[k] = v_q[group_col][{group_index, 2'(k)}];
  end

  // renormalization: the column's largest element lands in the top octave below 2^16
  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_renorm
    assign diff[lane] = diff_t'(mag_q[z_col]) - ColumnTopMag
        - diff_t'(shift_q[z_col][z_elem|VecElemWidth'(lane)]);
    assign settled[lane].re = settle(moved2_q[lane].re, moved2_q[lane].round);
    assign settled[lane].im = settle(moved2_q[lane].im, moved2_q[lane].round);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      renorm1_q <= 1'b0;
      renorm2_q <= 1'b0;
    end else begin
      renorm1_q <= renorm_en;
      renorm2_q <= renorm1_q;
    end
  end

  always_ff @(posedge clk) begin
    if (renorm_en) begin
      renorm_col1_q  <= z_col;
      renorm_pair1_q <= z_elem[VecElemWidth-1:1];
      renorm_data1_q <= z_data;
      diff1_q        <= diff;
    end
    if (renorm1_q) begin
      renorm_col2_q  <= renorm_col1_q;
      renorm_pair2_q <= renorm_pair1_q;
      for (int lane = 0; lane < NumLanes; lane++) begin
        moved2_q[lane] <= move(renorm_data1_q[lane], diff1_q[lane]);
      end
    end
  end

  assign renorm_busy = renorm1_q || renorm2_q;

  // column magnitudes of the matvec in progress
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mag_q <= '0;
    end else begin
      for (int c = 0; c < VecCols; c++) begin
        if (mv_start && mv_mask[c]) begin
          mag_q[c] <= '0;
        end else if (norm_en && norm_col == VecColWidth'(c) && norm_mag > mag_q[c]) begin
          mag_q[c] <= norm_mag;
        end
      end
    end
  end

  assign column_mag = mag_q;

  // writes, never two to one element in a cycle
  always_ff @(posedge clk) begin
    for (int c = 0; c < VecCols; c++) begin
      for (int e = 0; e < NumInputs; e++) begin
        if (load_en && !load_to_z && load_col == VecColWidth'(c) && load_group == VecChunkWidth'(e / GroupLen)) begin
          v_q[c][e] <= load_data[e%GroupLen];
        end else if (pair_en && !pair_to_z && pair_col == VecColWidth'(c)
            && pair_index == PairWidth'(e / NumLanes)) begin
          v_q[c][e] <= pair_data[e%NumLanes];
        end

        if (load_en && load_to_z && load_col == VecColWidth'(c) && load_group == VecChunkWidth'(e / GroupLen)) begin
          z_q[c][e] <= load_data[e%GroupLen];
        end else if (pair_en && pair_to_z && pair_col == VecColWidth'(c)
            && pair_index == PairWidth'(e / NumLanes)) begin
          z_q[c][e] <= pair_data[e%NumLanes];
        end else if (norm_en && norm_col == VecColWidth'(c) && norm_row == VecElemWidth'(e)) begin
          z_q[c][e] <= norm_mant;
          shift_q[c][e] <= norm_shift;
        end else if (renorm2_q && renorm_col2_q == VecColWidth'(c) && renorm_pair2_q == PairWidth'(e / NumLanes)) begin
          z_q[c][e] <= settled[e%NumLanes];
        end
      end
    end
  end

endmodule
