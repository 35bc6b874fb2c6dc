// Snoop-filter entry to RAM word: tag and directory code words side by side
module sph_sf_word_enc
  import sph_cfg_pkg::*;
  import sph_pkg::*;
  import sph_sf_pkg::*;
(
    input  sf_tag_t  tag_i,
    input  sf_dir_t  dir_i,
    output sf_word_t word_o
);

  logic [TAG_CODE_W-1:0] tag_code;
  logic [DIR_CODE_W-1:0] dir_code;

  sph_secded_enc #(
      .DATA_W(SF_TAG_W)
  ) u_tag_enc (
      .data_i(tag_i),
      .code_o(tag_code)
  );

  sph_secded_enc #(
      .DATA_W(DIR_DATA_W)
  ) u_dir_enc (
      .data_i(DIR_DATA_W'(dir_i)),
      .code_o(dir_code)
  );

  assign word_o = {dir_code, COLUMN_W'(tag_code)};

endmodule
