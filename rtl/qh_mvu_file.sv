module qh_mvu_file
  import qh_pkg::*;
  import qh_mvu_pkg::*;
#(
    parameter bit HasVFile = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // lane pair reads, a cycle after the address
    input  logic  [VecColWidth-1:0] next_v_col,
    input  logic  [  PairWidth-1:0] next_v_pair,
    output mant_t [   NumLanes-1:0] v_data,
    input  logic  [VecColWidth-1:0] next_z_col,
    input  logic  [  PairWidth-1:0] next_z_pair,
    output mant_t [   NumLanes-1:0] z_data,

    // load of four elements
    input logic                      load_en,
    input logic                      load_to_z,
    input logic  [  VecColWidth-1:0] load_col,
    input logic  [VecChunkWidth-1:0] load_group,
    input mant_t [     GroupLen-1:0] load_data,

    // axpy and scale results
    input logic                    pair_en,
    input logic                    pair_to_z,
    input logic  [VecColWidth-1:0] pair_col,
    input logic  [  PairWidth-1:0] pair_index,
    input mant_t [   NumLanes-1:0] pair_data,

    // matvec results
    input logic                           mv_start,
    input col_mask_t                      mv_mask,
    input logic                           norm_en,
    input logic      [   VecColWidth-1:0] norm_col,
    input logic      [  VecElemWidth-1:0] norm_row,
    input mant_t                          norm_mant,
    input logic      [ElemShiftWidth-1:0] norm_shift,
    input logic      [      MagWidth-1:0] norm_mag,

    // renormalization, on the z port
    input  logic                             renorm_en,
    output logic                             renorm_busy,
    output logic [VecCols-1:0][MagWidth-1:0] column_mag
);

  localparam int unsigned DiffWidth = MagWidth + 2;
  localparam int unsigned KeepWidth = MantWidth + 1;
  localparam int unsigned SlotCount = VecCols * ElemPairs;
  localparam int unsigned GroupWidth = VecElemWidth - $clog2(GroupLen);
  localparam logic signed [DiffWidth-1:0] ColumnTopMag = DiffWidth'(ColumnTop);
  localparam logic signed [KeepWidth:0] RoundOne = 1;

  typedef logic signed [DiffWidth-1:0] diff_t;
  typedef logic signed [MantWidth-1:0] part_t;
  typedef logic signed [KeepWidth-1:0] keep_t;

  // element shift to column shift
  typedef struct packed {
    logic  round;
    keep_t re;
    keep_t im;
  } moved_t;

  // four-element write port
  typedef struct packed {
    logic                   en;
    logic [VecColWidth-1:0] col;
    logic [GroupWidth-1:0]  group;
    logic [GroupLen-1:0]    mask;
    mant_t [GroupLen-1:0]   data;
  } group_write_t;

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

  // pair write into half group
  function automatic group_write_t pair_write(
      logic [VecColWidth-1:0] col, logic [PairWidth-1:0] index, mant_t [NumLanes-1:0] data);
    group_write_t write;
    write.en = 1'b1;
    write.col = col;
    write.group = index[PairWidth-1:1];
    write.mask = index[0] ? GroupLen'(2'b11) << NumLanes : GroupLen'(2'b11);
    for (int k = 0; k < GroupLen; k++) begin
      write.data[k] = data[k%NumLanes];
    end
    return write;
  endfunction

  // one-hot and-or pair read
  function automatic mant_t [NumLanes-1:0] read_pair(mant_t [VecCols-1:0][NumInputs-1:0] file,
                                                     logic [VecColWidth-1:0] col,
                                                     logic [PairWidth-1:0] pair);
    mant_t [ NumLanes-1:0] data;
    logic  [SlotCount-1:0] hot;
    hot = '0;
    hot[{col, pair}] = 1'b1;
    data = '0;
    for (int c = 0; c < VecCols; c++) begin
      for (int p = 0; p < ElemPairs; p++) begin
        for (int lane = 0; lane < NumLanes; lane++) begin
          data[lane] = data[lane] |
              (file[c][NumLanes*p+lane] & {$bits(mant_t) {hot[c*ElemPairs+p]}});
        end
      end
    end
    return data;
  endfunction

  mant_t [VecCols-1:0][NumInputs-1:0] v_q;
  mant_t [VecCols-1:0][NumInputs-1:0] z_q;
  logic [VecCols-1:0][NumInputs-1:0][ElemShiftWidth-1:0] shift_q;
  logic [VecCols-1:0][MagWidth-1:0] mag_q;
  logic [VecColWidth-1:0] v_col_q;
  logic [PairWidth-1:0] v_pair_q;
  logic [VecColWidth-1:0] z_col_q;
  logic [PairWidth-1:0] z_pair_q;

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
  logic [NumLanes-1:0][ElemShiftWidth-1:0] elem_shift;
  group_write_t v_write;
  group_write_t z_write;

  // pair reads
  // The read address is registered to keep the select off any path from an
  // input port to an output port. The select reads the file as it stands, so
  // a write in the previous cycle is seen as before.
  always_ff @(posedge clk) begin
    v_col_q  <= next_v_col;
    v_pair_q <= next_v_pair;
    z_col_q  <= next_z_col;
    z_pair_q <= next_z_pair;
  end

  // Without the V file, as in the reduced-size layout, v_data reads as zero.
  assign v_data = HasVFile ? read_pair(v_q, v_col_q, v_pair_q) : '0;
  assign z_data = read_pair(z_q, z_col_q, z_pair_q);

  // renormalization puts the column's largest element in the top octave below 2^16
  always_comb begin
    elem_shift = '0;
    for (int p = 0; p < ElemPairs; p++) begin
      if (z_pair_q == PairWidth'(p)) begin
        for (int lane = 0; lane < NumLanes; lane++) begin
          elem_shift[lane] = shift_q[z_col_q][NumLanes*p+lane];
        end
      end
    end
  end

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_renorm
    assign diff[lane] = diff_t'(mag_q[z_col_q]) - ColumnTopMag - diff_t'(elem_shift[lane]);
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
      renorm_col1_q  <= z_col_q;
      renorm_pair1_q <= z_pair_q;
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

  // matvec column magnitudes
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

  // write port select
  always_comb begin
    v_write = '0;
    z_write = '0;
    if (load_en && !load_to_z) begin
      v_write = {1'b1, load_col, load_group, {GroupLen{1'b1}}, load_data};
    end
    if (pair_en && !pair_to_z) begin
      v_write = pair_write(pair_col, pair_index, pair_data);
    end

    if (load_en && load_to_z) begin
      z_write = {1'b1, load_col, load_group, {GroupLen{1'b1}}, load_data};
    end
    if (pair_en && pair_to_z) begin
      z_write = pair_write(pair_col, pair_index, pair_data);
    end
    if (norm_en) begin
      z_write.en = 1'b1;
      z_write.col = norm_col;
      z_write.group = norm_row[VecElemWidth-1:$clog2(GroupLen)];
      z_write.mask = GroupLen'(1) << norm_row[$clog2(GroupLen)-1:0];
      z_write.data = {GroupLen{norm_mant}};
    end
    if (renorm2_q) begin
      z_write = pair_write(renorm_col2_q, renorm_pair2_q, settled);
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < VecCols; c++) begin
      for (int e = 0; e < NumInputs; e++) begin
        if (HasVFile && v_write.en && v_write.col == VecColWidth'(c)
            && v_write.group == GroupWidth'(e / GroupLen) && v_write.mask[e%GroupLen]) begin
          v_q[c][e] <= v_write.data[e%GroupLen];
        end
        if (z_write.en && z_write.col == VecColWidth'(c) && z_write.group == GroupWidth'(e / GroupLen)
            && z_write.mask[e%GroupLen]) begin
          z_q[c][e] <= z_write.data[e%GroupLen];
        end
        if (norm_en && norm_col == VecColWidth'(c) && norm_row == VecElemWidth'(e)) begin
          shift_q[c][e] <= norm_shift;
        end
      end
    end
  end

endmodule
