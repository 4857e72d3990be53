module qh_wstore_response
  import qh_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
          qh_wread_if.provider wread,

    // stage 1
    input logic  s1_valid,
    input beat_t s1_beat,
    input logic  s1_projected,
    input logic  s1_read_shift,
    input logic  s1_group,
    input logic  s1_loaded,

    // bank shift word of the read
    input shift_word_t bank_shift_word,

    // staging
    input logic        [BeatsPerChannel-1:0] row_written,
    input logic                              shift_written,
    input weight_row_t [BeatsPerChannel-1:0] stage_rows,
    input shift_word_t                       stage_shift,

    // ram data
    input weight_row_t [BeatsPerChannel-1:0] quiescent_rdata,
    input weight_row_t                       projected_rdata,
    input shift_word_t                       shift_rdata
);

  typedef struct packed {
    logic valid;
    beat_t beat;
    logic projected;
    logic row_staged;
    logic read_shift;
    logic shift_staged;
    shift_word_t bank_shift;
    logic loaded;
  } read_s2_t;

  read_s2_t s2;
  weight_row_t s2_row;
  shift_word_t s2_table_shift;
  shift_word_t shift_hold;
  weight_row_t out_row;
  shift_word_t out_shift;
  logic out_loaded;
  logic out_valid;

  // stage 2: ram data
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2.valid <= 1'b0;
    end else begin
      s2.valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2.beat <= s1_beat;
      s2.projected <= s1_projected;
      // rows a started group has not written yet come from staging
      s2.row_staged <= s1_group && !row_written[s1_beat];
      s2.read_shift <= s1_read_shift;
      s2.shift_staged <= s1_group && !shift_written;
      s2.bank_shift <= bank_shift_word;
      s2.loaded <= s1_loaded;
    end
  end

  always_comb begin
    if (s2.projected) begin
      s2_row = projected_rdata;
    end else if (s2.row_staged) begin
      s2_row = stage_rows[s2.beat];
    end else begin
      s2_row = quiescent_rdata[s2.beat];
    end
  end

  assign s2_table_shift = s2.shift_staged ? stage_shift : shift_rdata;

  always_ff @(posedge clk) begin
    if (s2.valid && s2.read_shift) begin
      shift_hold <= s2_table_shift;
    end
  end

  // stage 3: response
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= s2.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s2.valid) begin
      out_row <= s2_row;
      out_loaded <= s2.loaded;
      if (s2.projected) begin
        out_shift <= s2.bank_shift;
      end else if (s2.read_shift) begin
        out_shift <= s2_table_shift;
      end else begin
        out_shift <= shift_hold;
      end
    end
  end

  assign wread.rvalid = rst_n && out_valid;
  assign wread.row = out_row;
  assign wread.shift = out_shift;
  assign wread.loaded = out_loaded;

endmodule
