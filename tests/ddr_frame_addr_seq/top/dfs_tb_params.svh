// Parameter set of the top-level bench: the defaults, or the small set when
// built with +define+DFS_SMALL. Shared by tb_ddr_frame_addr_seq and the bench package.
`ifdef DFS_SMALL
localparam int TB_STREAMS = 2;
localparam int TB_BANKS = 8;
`else
localparam int TB_STREAMS = 4;
localparam int TB_BANKS = 16;
`endif
localparam int TB_ROW_W = 16;
localparam int TB_COL_W = 10;
localparam int TB_TS_W = 16;
localparam int TB_CNT_W = 16;
localparam int TB_BA_W = $clog2(TB_BANKS);
localparam int TB_ADDR_W = TB_ROW_W + TB_BA_W + TB_COL_W;
