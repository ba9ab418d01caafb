// command names for messages, included after phc_defs.vh
function automatic string row_name(logic [3:0] t);
  case (t)
    PHC_ROW_ACT: return "ACT";
    PHC_ROW_PRE: return "PRE";
    PHC_ROW_PREA: return "PREA";
    PHC_ROW_REFAB: return "REFab";
    PHC_ROW_REFPB: return "REFpb";
    PHC_ROW_MRS: return "MRS";
    PHC_ROW_PDE: return "PDE";
    PHC_ROW_PDX: return "PDX";
    PHC_ROW_SRE: return "SRE";
    PHC_ROW_SRX: return "SRX";
    default: return $sformatf("row type %0d", t);
  endcase
endfunction

function automatic string col_name(logic [1:0] t);
  case (t)
    PHC_COL_RD: return "RD";
    PHC_COL_RDA: return "RDA";
    PHC_COL_WR: return "WR";
    default: return "WRA";
  endcase
endfunction
