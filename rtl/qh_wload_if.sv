interface qh_wload_if;
  import qh_pkg::*;

  // beats 0 to 127 carry weight words 2k and 2k+1, beat 128 the shift word
  localparam int unsigned StageBeats = NumBeams * NumInputs / 2 + 1;

  logic st_wr;
  logic [$clog2(StageBeats)-1:0] st_index;
  logic [AxiDataWidth-1:0] st_data;

  // staging may be written only while busy is low
  logic group_req;
  channel_t group_channel;
  logic busy;

  modport dma(output st_wr, st_index, st_data, group_req, group_channel, input busy);
  modport wstore(input st_wr, st_index, st_data, group_req, group_channel, output busy);
endinterface
