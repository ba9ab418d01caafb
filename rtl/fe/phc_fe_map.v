module phc_fe_map (
    phc_fe_map_mode,
    phc_fe_map_hash,
    phc_fe_map_unit,
    phc_fe_map_pc,
    phc_fe_map_bg,
    phc_fe_map_ba,
    phc_fe_map_row,
    phc_fe_map_col
);

  /* verilator lint_off UNUSEDPARAM */
  // shared constants, not all used here
  `include "phc_defs.vh"
  `include "phc_table.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire phc_fe_map_mode;
  input wire [PHC_C_HASH_W-1:0] phc_fe_map_hash;
  input wire [PHC_UNIT_ADDR_W-1:0] phc_fe_map_unit;
  output wire phc_fe_map_pc;
  output wire [PHC_BG_W-1:0] phc_fe_map_bg;
  output wire [PHC_BA_W-1:0] phc_fe_map_ba;
  output wire [PHC_ROW_W-1:0] phc_fe_map_row;
  output wire [PHC_COL_W-1:0] phc_fe_map_col;

  localparam integer ROW_LSB = PHC_UNIT_ADDR_W - PHC_ROW_W;

  wire [PHC_ROW_W-1:0] phc_fe_map_row_bits = phc_fe_map_unit[PHC_UNIT_ADDR_W-1:ROW_LSB];
  wire [ PHC_BA_W-1:0] phc_fe_map_ba_raw;
  wire [ PHC_BG_W-1:0] phc_fe_map_bg_raw = phc_fe_map_unit[2:1];

  // field order per mode
  assign phc_fe_map_ba_raw = phc_fe_map_mode ? phc_fe_map_unit[4:3] : phc_fe_map_unit[8:7];
  assign phc_fe_map_col = phc_fe_map_mode ? phc_fe_map_unit[8:5] : phc_fe_map_unit[6:3];
  assign phc_fe_map_row = phc_fe_map_row_bits;

  // xor hash on row parity
  assign phc_fe_map_pc = phc_fe_map_unit[0] ^
      (^(phc_fe_map_row_bits & phc_fe_map_hash[PHC_H_PC*PHC_ROW_W+:PHC_ROW_W]));
  assign phc_fe_map_bg[0] = phc_fe_map_bg_raw[0] ^
      (^(phc_fe_map_row_bits & phc_fe_map_hash[PHC_H_BG0*PHC_ROW_W+:PHC_ROW_W]));
  assign phc_fe_map_bg[1] = phc_fe_map_bg_raw[1] ^
      (^(phc_fe_map_row_bits & phc_fe_map_hash[PHC_H_BG1*PHC_ROW_W+:PHC_ROW_W]));
  assign phc_fe_map_ba[0] = phc_fe_map_ba_raw[0] ^
      (^(phc_fe_map_row_bits & phc_fe_map_hash[PHC_H_BA0*PHC_ROW_W+:PHC_ROW_W]));
  assign phc_fe_map_ba[1] = phc_fe_map_ba_raw[1] ^
      (^(phc_fe_map_row_bits & phc_fe_map_hash[PHC_H_BA1*PHC_ROW_W+:PHC_ROW_W]));

endmodule
