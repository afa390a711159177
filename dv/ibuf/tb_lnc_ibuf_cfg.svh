// Testbench configurations

`ifdef IBUF_TB_LOCAL
localparam string TB_CONFIG = "local_";
localparam int unsigned TB_FLIT_W = 64;
localparam int unsigned TB_NUM_VC = 3;
localparam int unsigned TB_NUM_RVC = 1;
localparam int unsigned TB_VC_DEPTH = 4;
localparam int unsigned TB_RVC_DEPTH = 4;
localparam bit TB_LOCAL = 1'b1;
`elsif IBUF_TB_MIN
localparam string TB_CONFIG = "min_";
localparam int unsigned TB_FLIT_W = 64;
localparam int unsigned TB_NUM_VC = 1;
localparam int unsigned TB_NUM_RVC = 1;
localparam int unsigned TB_VC_DEPTH = 4;
localparam int unsigned TB_RVC_DEPTH = 4;
localparam bit TB_LOCAL = 1'b0;
`elsif IBUF_TB_MAX
localparam string TB_CONFIG = "max_";
localparam int unsigned TB_FLIT_W = 512;
localparam int unsigned TB_NUM_VC = 3;
localparam int unsigned TB_NUM_RVC = 3;
localparam int unsigned TB_VC_DEPTH = 16;
localparam int unsigned TB_RVC_DEPTH = 5;
localparam bit TB_LOCAL = 1'b0;
`else
localparam string TB_CONFIG = "";
localparam int unsigned TB_FLIT_W = lnc_pkg::FLIT_W_DEFAULT;
localparam int unsigned TB_NUM_VC = lnc_pkg::NUM_VC_DEFAULT;
localparam int unsigned TB_NUM_RVC = lnc_pkg::NUM_RVC_DEFAULT;
localparam int unsigned TB_VC_DEPTH = lnc_pkg::VC_DEPTH_DEFAULT;
localparam int unsigned TB_RVC_DEPTH = lnc_pkg::RVC_DEPTH_DEFAULT;
localparam bit TB_LOCAL = 1'b0;
`endif
