// Small timing set of the formal harnesses

// Keep every value small and distinct enough that each rule can bind within a short trace
localparam [ARD_TIM_W-1:0] FV_RCD = 16'd2;
localparam [ARD_TIM_W-1:0] FV_RPPB = 16'd2;
localparam [ARD_TIM_W-1:0] FV_RPAB = 16'd3;
localparam [ARD_TIM_W-1:0] FV_RAS = 16'd4;
localparam [ARD_TIM_W-1:0] FV_RC = 16'd7;
localparam [ARD_TIM_W-1:0] FV_RRDL = 16'd2;
localparam [ARD_TIM_W-1:0] FV_RRDS = 16'd1;
localparam [ARD_TIM_W-1:0] FV_FAW = 16'd9;
localparam [ARD_TIM_W-1:0] FV_CCDL = 16'd4;
localparam [ARD_TIM_W-1:0] FV_CCDS = 16'd2;
localparam [ARD_TIM_W-1:0] FV_WTRL = 16'd3;
localparam [ARD_TIM_W-1:0] FV_WTRS = 16'd2;
localparam [ARD_TIM_W-1:0] FV_RTW = 16'd5;
localparam [ARD_TIM_W-1:0] FV_WR = 16'd3;
localparam [ARD_TIM_W-1:0] FV_RTP = 16'd2;
localparam [ARD_TIM_W-1:0] FV_CCDMW = 16'd6;
localparam [ARD_TIM_W-1:0] FV_RKRD = 16'd2;
localparam [ARD_TIM_W-1:0] FV_RKWR = 16'd2;
localparam [ARD_TIM_W-1:0] FV_RFCAB = 16'd8;
localparam [ARD_TIM_W-1:0] FV_RFCPB = 16'd5;
localparam [ARD_TIM_W-1:0] FV_PBR2PBR = 16'd4;
localparam [ARD_TIM_W-1:0] FV_REFI = 16'd9;
localparam [ARD_TIM_W-1:0] FV_REFIPB = 16'd4;
localparam [ARD_TIM_W-1:0] FV_XP = 16'd2;
localparam [ARD_TIM_W-1:0] FV_XSR = 16'd5;
localparam [ARD_TIM_W-1:0] FV_SR = 16'd3;
localparam [ARD_TIM_W-1:0] FV_MRW = 16'd2;
localparam [ARD_TIM_W-1:0] FV_MRD = 16'd2;
localparam [ARD_TIM_W-1:0] FV_RDLAT = 16'd5;
localparam [ARD_TIM_W-1:0] FV_WDLAT = 16'd2;

// Pack the fields in ARD_T_* order, field 0 lowest
localparam [30*ARD_TIM_W-1:0] FV_TIMING_SET = {
  FV_WDLAT,
  FV_RDLAT,
  FV_MRD,
  FV_MRW,
  FV_SR,
  FV_XSR,
  FV_XP,
  FV_REFIPB,
  FV_REFI,
  FV_PBR2PBR,
  FV_RFCPB,
  FV_RFCAB,
  FV_RKWR,
  FV_RKRD,
  FV_CCDMW,
  FV_RTP,
  FV_WR,
  FV_RTW,
  FV_WTRS,
  FV_WTRL,
  FV_CCDS,
  FV_CCDL,
  FV_FAW,
  FV_RRDS,
  FV_RRDL,
  FV_RC,
  FV_RAS,
  FV_RPAB,
  FV_RPPB,
  FV_RCD
};
