interface qh_tri_if;
  import qh_pkg::*;

  logic rd_en;
  tri_row_idx_t rd_row;

  // TriReadLatency cycles after rd_en
  tri_row_t rd_data;

  modport bfp(input rd_en, rd_row, output rd_data);
  modport mvu(output rd_en, rd_row, input rd_data);
endinterface
