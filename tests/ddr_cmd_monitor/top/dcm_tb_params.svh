// Parameter set of the top-level bench: the defaults, or the small set when
// built with +define+DCM_SMALL. Shared by tb_ddr_cmd_monitor and the bench package.
`ifdef DCM_SMALL
localparam int TB_BANKS = 8;
localparam int TB_PEND_DEPTH = 4;
`else
localparam int TB_BANKS = 16;
localparam int TB_PEND_DEPTH = 8;
`endif
localparam int TB_ROW_W = 16;
localparam int TB_COL_W = 10;
localparam int TB_TS_W = 16;
localparam int TB_CNT_W = 16;
localparam int TB_BA_W = $clog2(TB_BANKS);
localparam int TB_OCC_W = $clog2(TB_PEND_DEPTH + 1);
