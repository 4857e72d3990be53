module qh_wstore_host
  import qh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // read window
    input  logic                           req,
    input  logic [WstoreHostAddrWidth-1:0] addr,
    output logic                           rvalid,
    output logic [                   31:0] rdata,

    // ram requests in free cycles
    output logic           want_quiescent,
    output beat_t          quiescent_beat,
    output channel_t       quiescent_channel,
    output logic           want_projected,
    output logic     [7:0] projected_row,
    output logic           want_shift,
    output channel_t       shift_channel,
    input  logic           grant,
    output logic     [5:0] bank_shift_index,

    // read data after grant
    input weight_row_t [BeatsPerChannel-1:0] quiescent_rdata,
    input weight_row_t                       projected_rdata,
    input shift_word_t                       shift_rdata,
    input shift_word_t                       bank_shift_rdata
);

  localparam int unsigned WeightIndexWidth = $clog2(WeightsPerRow);
  localparam int unsigned SignWidth = 16 - WeightWidth;

  // word offsets of the windows
  localparam logic [WstoreHostAddrWidth-1:0] ProjectedBase = 'h10000;
  localparam logic [WstoreHostAddrWidth-1:0] ShiftBase = 'h14000;
  localparam logic [WstoreHostAddrWidth-1:0] BankShiftBase = 'h14100;
  localparam logic [WstoreHostAddrWidth-1:0] WindowEnd = 'h14140;

  typedef enum logic [2:0] {
    RegionQuiescent,
    RegionProjected,
    RegionShift,
    RegionBankShift,
    RegionNone
  } region_e;

  logic pending;
  logic [WstoreHostAddrWidth-1:0] held_addr;
  region_e region;
  logic take;
  logic data_cycle;
  region_e data_region;
  beat_t data_beat;
  logic [WeightIndexWidth-1:0] data_index;
  weight_t weight;
  logic [31:0] word;
  logic read_valid;

  // request held until served
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= 1'b0;
    end else if (req && !pending) begin
      pending <= 1'b1;
    end else if (take) begin
      pending <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (req && !pending) begin
      held_addr <= addr;
    end
  end

  // address decode
  always_comb begin
    if (held_addr < ProjectedBase) begin
      region = RegionQuiescent;
    end else if (held_addr < ShiftBase) begin
      region = RegionProjected;
    end else if (held_addr < BankShiftBase) begin
      region = RegionShift;
    end else if (held_addr < WindowEnd) begin
      region = RegionBankShift;
    end else begin
      region = RegionNone;
    end
  end

  assign quiescent_channel = held_addr[15:8];
  assign quiescent_beat = held_addr[4:3];
  assign projected_row = {held_addr[13:8], held_addr[4:3]};
  assign shift_channel = held_addr[7:0];

  assign want_quiescent = pending && region == RegionQuiescent;
  assign want_projected = pending && region == RegionProjected;
  assign want_shift = pending && region == RegionShift;
  assign take = pending && (grant || region == RegionBankShift || region == RegionNone);

  // data cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      data_cycle <= 1'b0;
    end else begin
      data_cycle <= take;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      data_region <= region;
      data_beat <= quiescent_beat;
      data_index <= {held_addr[7:5], held_addr[2:0]};
      bank_shift_index <= held_addr[5:0];
    end
  end

  always_comb begin
    weight = data_region == RegionQuiescent ? quiescent_rdata[data_beat][data_index] :
        projected_rdata[data_index];
    case (data_region)
      RegionQuiescent, RegionProjected: begin
        word = {
          {SignWidth{weight.im[WeightWidth-1]}},
          weight.im,
          {SignWidth{weight.re[WeightWidth-1]}},
          weight.re
        };
      end
      RegionShift: word = shift_rdata;
      RegionBankShift: word = bank_shift_rdata;
      default: word = '0;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
    end else begin
      read_valid <= data_cycle;
    end
  end

  assign rvalid = rst_n && read_valid;

  always_ff @(posedge clk) begin
    if (data_cycle) begin
      rdata <= word;
    end
  end

endmodule
