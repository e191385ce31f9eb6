// Parameter set of the top-level bench: the defaults, or the small set when
// built with +define+DRA_SMALL. Shared by tb_ddr_refresh_auditor and the bench package.
`ifdef DRA_SMALL
localparam int TB_BANKS = 4;
localparam int TB_INTERVAL_W = 14;
localparam int TB_TS_W = 8;
localparam int TB_CNT_W = 4;
`else
localparam int TB_BANKS = 16;
localparam int TB_INTERVAL_W = 16;
localparam int TB_TS_W = 16;
localparam int TB_CNT_W = 16;
`endif
localparam int TB_ROW_W = 16;
localparam int TB_DEBT_W = 7;
localparam int TB_BA_W = $clog2(TB_BANKS);
