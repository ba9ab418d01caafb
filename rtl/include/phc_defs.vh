// geometry
localparam integer PHC_NUM_PC = 2;
localparam integer PHC_BG_W = 2;
localparam integer PHC_BA_W = 2;
localparam integer PHC_BANK_W = 4;
localparam integer PHC_NUM_BANK = 16;
localparam integer PHC_ROW_W = 15;
localparam integer PHC_COL_W = 4;
localparam integer PHC_POINT_W = 2;
localparam integer PHC_NUM_POINT = 3;

// frequency and power unit
localparam integer PHC_FPU_STATE_W = 4;

// axi port
localparam integer PHC_ADDR_W = 32;
localparam integer PHC_ID_W = 8;
localparam integer PHC_LEN_W = 8;
localparam integer PHC_SIZE_W = 3;
localparam integer PHC_BURST_W = 2;
localparam integer PHC_RESP_W = 2;
localparam integer PHC_AXI_DATA_W = 512;
localparam integer PHC_AXI_STRB_W = 64;
localparam integer PHC_UNIT_ADDR_W = 24;
localparam integer PHC_MEM_TOP_BIT = 30;

localparam [PHC_BURST_W-1:0] PHC_BURST_FIXED = 2'd0;
localparam [PHC_BURST_W-1:0] PHC_BURST_INCR = 2'd1;
localparam [PHC_BURST_W-1:0] PHC_BURST_WRAP = 2'd2;

localparam [PHC_RESP_W-1:0] PHC_RESP_OKAY = 2'd0;
localparam [PHC_RESP_W-1:0] PHC_RESP_DECERR = 2'd3;

// apb port
localparam integer PHC_APB_ADDR_W = 12;
localparam integer PHC_APB_DATA_W = 32;
localparam integer PHC_APB_STRB_W = PHC_APB_DATA_W / 8;
localparam integer PHC_APB_PROT_W = 3;

// phy data
localparam integer PHC_PHY_DATA_W = 256;
localparam integer PHC_PHY_STRB_W = 32;
localparam integer PHC_UNIT_BEATS = PHC_AXI_DATA_W / PHC_PHY_DATA_W;

// queues and buffers
localparam integer PHC_RQ_DEPTH = 64;
localparam integer PHC_WQ_DEPTH = 32;
localparam integer PHC_RSLOT_W = 6;
localparam integer PHC_WSLOT_W = 5;
localparam integer PHC_IRF_DEPTH = 32;

// row command types
localparam integer PHC_ROW_TYPE_W = 4;
localparam [PHC_ROW_TYPE_W-1:0] PHC_ROW_ACT = 4'd0;
localparam [PHC_ROW_TYPE_W-1:0] PHC_ROW_PRE = 4'd1;
localparam [PHC_ROW_TYPE_W-1:0] PHC_ROW_PREA = 4'd2;
localparam [PHC_ROW_TYPE_W-1:0] PHC_ROW_REFAB = 4'd3;
localparam [PHC_ROW_TYPE_W-1:0] PHC_ROW_REFPB = 4'd4;
localparam [PHC_ROW_TYPE_W-1:0] PHC_ROW_MRS = 4'd5;
localparam [PHC_ROW_TYPE_W-1:0] PHC_ROW_PDE = 4'd6;
localparam [PHC_ROW_TYPE_W-1:0] PHC_ROW_PDX = 4'd7;
localparam [PHC_ROW_TYPE_W-1:0] PHC_ROW_SRE = 4'd8;
localparam [PHC_ROW_TYPE_W-1:0] PHC_ROW_SRX = 4'd9;

// column command types
localparam integer PHC_COL_TYPE_W = 2;
localparam [PHC_COL_TYPE_W-1:0] PHC_COL_RD = 2'd0;
localparam [PHC_COL_TYPE_W-1:0] PHC_COL_RDA = 2'd1;
localparam [PHC_COL_TYPE_W-1:0] PHC_COL_WR = 2'd2;
localparam [PHC_COL_TYPE_W-1:0] PHC_COL_WRA = 2'd3;

// mrs fields carried in the row field
localparam integer PHC_MR_NUM = 8;
localparam integer PHC_MR_SEL_W = 3;
localparam integer PHC_MR_IDX_LSB = 8;
localparam integer PHC_MR_IDX_W = 4;
localparam integer PHC_MR_VAL_LSB = 0;
localparam integer PHC_MR_VAL_W = 8;

// refresh
localparam integer PHC_DEBT_W = 5;
localparam [1:0] PHC_REF_OFF = 2'd0;
localparam [1:0] PHC_REF_ALL_BANK = 2'd1;
localparam [1:0] PHC_REF_PER_BANK = 2'd2;
