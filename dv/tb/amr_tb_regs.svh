// ============================================================================
// amr_tb_regs.svh : register offsets and fields used by the tests
// ============================================================================

localparam logic [11:0] REG_ID                = 12'h000;
localparam logic [31:0] ID_VALUE              = 32'h414D_524F;
localparam logic [11:0] REG_CTRL              = 12'h008;
localparam int          CTRL_ENABLE           = 0;
localparam int          CTRL_SOFT_RST         = 1;
localparam logic [11:0] REG_STATUS            = 12'h00C;
localparam logic [11:0] REG_COND_GAIN         = 12'h040;
localparam logic [31:0] COND_GAIN_RESET       = 32'h010C_0100;
localparam int          COND_GAIN_STEP_ENABLE = 25;
localparam logic [11:0] REG_COND_LEVEL        = 12'h044;
localparam logic [11:0] REG_FRAME             = 12'h080;
localparam int          FRAME_MOD_MASK        = 16;
localparam int          FRAME_BACKOFF         = 24;
localparam logic [11:0] REG_DMP               = 12'h0A0;
localparam logic [11:0] REG_EST_EPS           = 12'h0C0;
localparam logic [11:0] REG_EST_BETA_RE       = 12'h0C4;
localparam logic [11:0] REG_EST_BETA_IM       = 12'h0C8;
localparam logic [11:0] REG_EST_REJECT        = 12'h0CC;
localparam logic [11:0] REG_COUNT_BASE        = 12'h100;

// Event counters
localparam int          EVENT_EST_REJECTED    = 4;
localparam int          EVENT_SYM_ERASED      = 11;
localparam int          EVENT_HDR_OK          = 12;
localparam int          EVENT_HDR_FAIL        = 13;
localparam int          EVENT_SLIP            = 14;
localparam int          EVENT_SYM_DELIVERED   = 15;
localparam int          EVENT_SYM_DROPPED     = 16;
localparam int          EVENT_LOCK_LOST       = 17;
localparam int          EVENT_WIN_DROPPED     = 19;
localparam int          EVENT_COUNT           = 20;

function automatic logic [11:0] count_addr(int event_index);
  return REG_COUNT_BASE + 12'(4 * event_index);
endfunction
