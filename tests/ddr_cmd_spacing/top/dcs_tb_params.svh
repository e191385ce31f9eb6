// Parameter set of the top-level bench: the defaults, or the small set when
// built with +define+DCS_SMALL. Shared by tb_ddr_cmd_spacing and the bench package.
`ifdef DCS_SMALL
localparam int TB_BANKS = 8;
localparam int TB_VIOL_DEPTH = 2;
`else
localparam int TB_BANKS = 16;
localparam int TB_VIOL_DEPTH = 4;
`endif
localparam int TB_ROW_W = 16;
localparam int TB_TS_W = 16;
localparam int TB_CNT_W = 16;
localparam int TB_FIG_W = 8;
localparam int TB_BA_W = $clog2(TB_BANKS);
localparam int TB_OCC_W = $clog2(TB_VIOL_DEPTH + 1);
localparam int TB_RULES = 15;
localparam int TB_CLASSES = 16;
localparam int TB_AGE_MAX = (1 << TB_FIG_W) - 1;
