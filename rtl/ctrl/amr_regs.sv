// ============================================================================
// amr_regs.sv : APB4 registers, shadowed configuration and counters
// ============================================================================

module amr_regs
  import amr_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    s_apb_psel,
    input  logic                    s_apb_penable,
    input  logic                    s_apb_pwrite,
    input  logic     [        11:0] s_apb_paddr,
    input  logic     [        31:0] s_apb_pwdata,
    input  logic     [         3:0] s_apb_pstrb,
    input  logic     [         2:0] s_apb_pprot,
    output logic     [        31:0] s_apb_prdata,
    output logic                    s_apb_pready,
    output logic                    s_apb_pslverr,
    output cfg_t                    regs_cfg,
    output cfg_eq_t  [ SF_CFGS-1:0] regs_sf_eq,
    output cfg_dmp_t [ SF_CFGS-1:0] regs_sf_dmp,
    output logic                    regs_soft_rst,
    output logic                    regs_soft_rst_next,
    input  logic                    ctrl_regs_sf_boundary,
    input  logic                    ctrl_regs_apply_now,
    input  logic                    ctrl_regs_sf_created,
    input  logic     [SF_SEQ_W-1:0] ctrl_regs_sf_created_seq,
    input  status_t                 ctrl_regs_status,
    input  events_t                 unit_regs_events,
    input  logic                    ctrl_regs_win_dropped,
    output logic                    regs_irq
);

  // ==========================================================================
  // Map
  // ==========================================================================

  localparam logic [31:0] ID_VALUE = 32'h414D_524F;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;

  localparam logic [11:0] A_ID = 12'h000;
  localparam logic [11:0] A_VERSION = 12'h004;
  localparam logic [11:0] A_CTRL = 12'h008;
  localparam logic [11:0] A_STATUS = 12'h00C;
  localparam logic [11:0] A_IRQ_STATUS = 12'h010;
  localparam logic [11:0] A_IRQ_ENABLE = 12'h014;
  localparam logic [11:0] A_LOG_DATA = 12'h018;
  localparam logic [11:0] A_LOG_STATUS = 12'h01C;
  localparam logic [11:0] A_COND_GAIN = 12'h040;
  localparam logic [11:0] A_COND_LEVEL = 12'h044;
  localparam logic [11:0] A_COND_SETTLE = 12'h048;
  localparam logic [11:0] A_DET = 12'h050;
  localparam logic [11:0] A_EST_CTRL = 12'h060;
  localparam logic [11:0] A_EST_BETA = 12'h064;
  localparam logic [11:0] A_EST_CHECK = 12'h068;
  localparam logic [11:0] A_FRAME = 12'h080;
  localparam logic [11:0] A_LIMITS = 12'h084;
  localparam logic [11:0] A_WATCHDOG = 12'h088;
  localparam logic [11:0] A_EQ_EVM = 12'h090;
  localparam logic [11:0] A_EQ_LOOP = 12'h094;
  localparam logic [11:0] A_EQ_TIMING = 12'h098;
  localparam logic [11:0] A_DMP = 12'h0A0;
  localparam logic [11:0] A_EST_EPS = 12'h0C0;
  localparam logic [11:0] A_EST_BETA_RE = 12'h0C4;
  localparam logic [11:0] A_EST_BETA_IM = 12'h0C8;
  localparam logic [11:0] A_EST_REJECT = 12'h0CC;
  localparam logic [11:0] A_EST_C11 = 12'h0D0;
  localparam logic [11:0] A_EST_C12 = 12'h0D4;
  localparam logic [11:0] A_EST_C21 = 12'h0D8;
  localparam logic [11:0] A_EST_C22 = 12'h0DC;
  localparam logic [11:0] A_EST_NCO = 12'h0E0;
  localparam logic [11:0] A_EVM = 12'h0E4;
  localparam logic [11:0] A_LOOP_DELTA = 12'h0E8;
  localparam logic [11:0] A_COUNT_BASE = 12'h100;

  localparam int unsigned EVENTS = 20;
  localparam int unsigned IRQ_BITS = EVENTS + 1;
  localparam int unsigned IRQ_LOG_OVERFLOW = EVENTS;
  localparam int unsigned STEP_W = 4;
  localparam int unsigned LOG_DEPTH = 16;
  localparam int unsigned LOG_LEVEL_W = 5;
  localparam int unsigned LOG_TYPE_W = 5;

  // Event numbers, shared by counters, interrupt bits and log types
  localparam int unsigned EV_SAT = 0;
  localparam int unsigned EV_GAIN_STEP = 1;
  localparam int unsigned EV_SYNC_FOUND = 2;
  localparam int unsigned EV_EST_DONE = 3;
  localparam int unsigned EV_EST_REJECTED = 4;
  localparam int unsigned EV_DLY_CORRECTED = 5;
  localparam int unsigned EV_DLY_UNCORRECTABLE = 6;
  localparam int unsigned EV_FFT_OVERFLOW = 7;
  localparam int unsigned EV_CH_CORRECTED = 8;
  localparam int unsigned EV_CH_UNCORRECTABLE = 9;
  localparam int unsigned EV_CH_REFRESH_SKIPPED = 10;
  localparam int unsigned EV_SYM_ERASED = 11;
  localparam int unsigned EV_HDR_OK = 12;
  localparam int unsigned EV_HDR_FAIL = 13;
  localparam int unsigned EV_SLIP = 14;
  localparam int unsigned EV_SYM_DELIVERED = 15;
  localparam int unsigned EV_SYM_DROPPED = 16;
  localparam int unsigned EV_LOCK_LOST = 17;
  localparam int unsigned EV_WATCHDOG = 18;
  localparam int unsigned EV_WIN_DROPPED = 19;

  localparam logic [EVENTS-1:0] LOG_MASK = EVENTS'(
      (1 << EV_EST_REJECTED) | (1 << EV_DLY_UNCORRECTABLE) | (1 << EV_FFT_OVERFLOW)
      | (1 << EV_CH_UNCORRECTABLE) | (1 << EV_CH_REFRESH_SKIPPED) | (1 << EV_HDR_FAIL)
      | (1 << EV_SLIP) | (1 << EV_SYM_DROPPED) | (1 << EV_LOCK_LOST) | (1 << EV_WATCHDOG)
      | (1 << EV_WIN_DROPPED));

  // ==========================================================================
  // Reset values of the configuration
  // ==========================================================================

  function automatic cfg_t cfg_reset();
    cfg_t value;
    value                     = '0;
    value.cond.gain           = 12'd256;
    value.cond.dc_shift       = 4'd12;
    value.cond.dc_enable      = 1'b1;
    value.cond.gain_high      = 12'd516;
    value.cond.gain_low       = 12'd64;
    value.cond.gain_settle    = 16'd1024;
    value.det.threshold       = 16'h2666;
    value.det.plateau_min     = 8'd48;
    value.est.im_beta_max     = 16'hF000;
    value.est.image_max       = 16'h8000;
    value.est.spread_max      = 16'h4000;
    value.est.offset_max      = 16'h0600;
    value.est.weak_shift      = 8'd4;
    value.est.window_enable   = 1'b1;
    value.ctrl.n_data         = N_DATA_W'(64);
    value.ctrl.mod_mask       = 6'h3F;
    value.ctrl.backoff        = 8'd16;
    value.ctrl.holdover_max   = 4'd2;
    value.ctrl.hdr_fail_max   = 4'd3;
    value.ctrl.evm_loss_count = 8'd16;
    value.ctrl.watchdog       = 24'h10_0000;
    value.eq.evm_erase        = 16'h2000;
    value.eq.evm_loss         = 16'h4000;
    value.eq.min_pilots       = 6'd40;
    value.eq.loop_kp          = 5'd15;
    value.eq.loop_ki          = 5'd20;
    value.eq.smooth_enable    = 1'b1;
    value.eq.timing_enable    = 1'b1;
    value.eq.timing_kt        = 4'd1;
    value.eq.timing_kr        = 4'd4;
    value.dmp.dc_guard        = DC_GUARD_W'(4);
    value.dmp.llr_scale       = 8'd16;
    return value;
  endfunction

  // ==========================================================================
  // APB access
  // ==========================================================================

  logic        ready_q;
  logic        setup_c;
  logic        write_c;
  logic        read_c;
  logic [31:0] read_data_q;
  logic        error_q;
  logic [31:0] strobe_mask_c;

  always_comb begin
    setup_c = s_apb_psel && !s_apb_penable;
    write_c = s_apb_psel && s_apb_penable && ready_q && s_apb_pwrite && !error_q;
    read_c  = s_apb_psel && s_apb_penable && ready_q && !s_apb_pwrite;
    for (int unsigned b = 0; b < 4; b++) begin
      strobe_mask_c[8*b+:8] = {8{s_apb_pstrb[b]}};
    end
  end

  // PREADY stays low until the first cycle out of reset.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  // Gated by the reset itself as well, so that PREADY is low during reset
  // whatever state the flop starts in.
  assign s_apb_pready  = ready_q && rst_n;
  assign s_apb_prdata  = (s_apb_psel && s_apb_penable) ? read_data_q : '0;
  assign s_apb_pslverr = s_apb_psel && s_apb_penable && error_q;

  // ==========================================================================
  // Register state
  // ==========================================================================

  cfg_t                               staged_q;
  cfg_t                               active_q;
  logic                               enable_q;
  logic                               soft_rst_q;
  logic [   IRQ_BITS-1:0]             irq_status_q;
  logic [   IRQ_BITS-1:0]             irq_enable_q;
  logic [     EVENTS-1:0]             event_q;
  logic [     EVENTS-1:0][STEP_W-1:0] event_step_q;
  logic [     EVENTS-1:0]             count_clear_c;
  logic [     EVENTS-1:0][      31:0] count_value;
  logic                               log_valid;
  logic [ LOG_TYPE_W-1:0]             log_type;
  logic [   SF_SEQ_W-1:0]             log_sf_seq;
  logic [LOG_LEVEL_W-1:0]             log_level;
  logic                               log_overflow;
  logic                               log_overflow_q;
  logic                               log_pop_c;

  // ==========================================================================
  // Read mux
  // ==========================================================================

  logic [           31:0]             read_mux_c;
  logic                               read_hit_c;
  logic                               read_only_c;

  always_comb begin
    read_mux_c  = '0;
    read_hit_c  = 1'b1;
    read_only_c = 1'b0;

    case (s_apb_paddr)
      A_ID: begin
        read_mux_c  = ID_VALUE;
        read_only_c = 1'b1;
      end
      A_VERSION: begin
        read_mux_c  = VERSION_VALUE;
        read_only_c = 1'b1;
      end
      A_CTRL: read_mux_c = {30'd0, soft_rst_q, enable_q};
      A_STATUS: begin
        read_mux_c  = {16'd0, ctrl_regs_status.sf_seq, 5'd0, ctrl_regs_status.state};
        read_only_c = 1'b1;
      end
      A_IRQ_STATUS: read_mux_c = 32'(irq_status_q);
      A_IRQ_ENABLE: read_mux_c = 32'(irq_enable_q);
      A_LOG_DATA: begin
        read_mux_c  = log_valid ? {1'b1, 10'd0, log_type, 8'd0, log_sf_seq} : '0;
        read_only_c = 1'b1;
      end
      A_LOG_STATUS: read_mux_c = {23'd0, log_overflow_q, 3'd0, log_level};
      A_COND_GAIN:
      read_mux_c = {
        6'd0,
        staged_q.cond.gain_step_enable,
        staged_q.cond.dc_enable,
        4'd0,
        staged_q.cond.dc_shift,
        4'd0,
        staged_q.cond.gain
      };
      A_COND_LEVEL: read_mux_c = {4'd0, staged_q.cond.gain_high, 4'd0, staged_q.cond.gain_low};
      A_COND_SETTLE: read_mux_c = {16'd0, staged_q.cond.gain_settle};
      A_DET: read_mux_c = {8'd0, staged_q.det.plateau_min, staged_q.det.threshold};
      A_EST_CTRL: read_mux_c = {16'd0, staged_q.est.weak_shift, 7'd0, staged_q.est.window_enable};
      A_EST_BETA: read_mux_c = {staged_q.est.image_max, staged_q.est.im_beta_max};
      A_EST_CHECK: read_mux_c = {staged_q.est.offset_max, staged_q.est.spread_max};
      A_FRAME:
      read_mux_c = {
        staged_q.ctrl.backoff, 2'd0, staged_q.ctrl.mod_mask, 5'd0, staged_q.ctrl.n_data
      };
      A_LIMITS:
      read_mux_c = {
        16'd0, staged_q.ctrl.evm_loss_count, staged_q.ctrl.hdr_fail_max, staged_q.ctrl.holdover_max
      };
      A_WATCHDOG: read_mux_c = {8'd0, staged_q.ctrl.watchdog};
      A_EQ_EVM: read_mux_c = {staged_q.eq.evm_loss, staged_q.eq.evm_erase};
      A_EQ_LOOP:
      read_mux_c = {
        7'd0,
        staged_q.eq.smooth_enable,
        3'd0,
        staged_q.eq.loop_ki,
        3'd0,
        staged_q.eq.loop_kp,
        2'd0,
        staged_q.eq.min_pilots
      };
      A_EQ_TIMING:
      read_mux_c = {
        20'd0, staged_q.eq.timing_kr, staged_q.eq.timing_kt, 3'd0, staged_q.eq.timing_enable
      };
      A_DMP: read_mux_c = {20'd0, staged_q.dmp.dc_guard, staged_q.dmp.llr_scale};
      A_EST_EPS: begin
        read_mux_c  = {ctrl_regs_status.est.eps_frac, ctrl_regs_status.est.eps_hat};
        read_only_c = 1'b1;
      end
      A_EST_BETA_RE: begin
        read_mux_c  = unsigned'(32'(ctrl_regs_status.est.beta_re));
        read_only_c = 1'b1;
      end
      A_EST_BETA_IM: begin
        read_mux_c  = unsigned'(32'(ctrl_regs_status.est.beta_im));
        read_only_c = 1'b1;
      end
      A_EST_REJECT: begin
        read_mux_c  = 32'(ctrl_regs_status.est.reject);
        read_only_c = 1'b1;
      end
      A_EST_C11: begin
        read_mux_c  = unsigned'(32'(ctrl_regs_status.est.set.c11));
        read_only_c = 1'b1;
      end
      A_EST_C12: begin
        read_mux_c  = unsigned'(32'(ctrl_regs_status.est.set.c12));
        read_only_c = 1'b1;
      end
      A_EST_C21: begin
        read_mux_c  = unsigned'(32'(ctrl_regs_status.est.set.c21));
        read_only_c = 1'b1;
      end
      A_EST_C22: begin
        read_mux_c  = unsigned'(32'(ctrl_regs_status.est.set.c22));
        read_only_c = 1'b1;
      end
      A_EST_NCO: begin
        read_mux_c  = unsigned'(ctrl_regs_status.est.set.nco_step);
        read_only_c = 1'b1;
      end
      A_EVM: begin
        read_mux_c  = 32'(ctrl_regs_status.evm);
        read_only_c = 1'b1;
      end
      A_LOOP_DELTA: begin
        read_mux_c  = unsigned'(ctrl_regs_status.loop_delta);
        read_only_c = 1'b1;
      end
      default: begin
        read_hit_c = 1'b0;
        for (int unsigned i = 0; i < EVENTS; i++) begin
          if (s_apb_paddr == A_COUNT_BASE + 12'(4 * i)) begin
            read_mux_c = count_value[i];
            read_hit_c = 1'b1;
          end
        end
      end
    endcase
  end

  // Read data and the error are taken in the setup phase, so the access
  // phase sees registered values. A setup phase that fell inside reset is
  // taken again while PREADY is still low.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_data_q <= '0;
      error_q     <= 1'b0;
    end else if (setup_c || (s_apb_psel && !ready_q)) begin
      read_data_q <= read_hit_c ? read_mux_c : '0;
      error_q     <= !read_hit_c || (s_apb_pwrite && read_only_c);
    end
  end

  // ==========================================================================
  // Writes
  // ==========================================================================

  logic [31:0] write_word_c;

  assign write_word_c = (read_data_q & ~strobe_mask_c) | (s_apb_pwdata & strobe_mask_c);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staged_q     <= cfg_reset();
      enable_q     <= 1'b0;
      soft_rst_q   <= 1'b0;
      irq_enable_q <= '0;
    end else if (write_c) begin
      case (s_apb_paddr)
        A_CTRL: begin
          enable_q   <= write_word_c[0];
          soft_rst_q <= write_word_c[1];
        end
        A_IRQ_ENABLE:  irq_enable_q <= write_word_c[IRQ_BITS-1:0];
        A_COND_GAIN: begin
          staged_q.cond.gain             <= write_word_c[11:0];
          staged_q.cond.dc_shift         <= write_word_c[19:16];
          staged_q.cond.dc_enable        <= write_word_c[24];
          staged_q.cond.gain_step_enable <= write_word_c[25];
        end
        A_COND_LEVEL: begin
          staged_q.cond.gain_low  <= write_word_c[11:0];
          staged_q.cond.gain_high <= write_word_c[27:16];
        end
        A_COND_SETTLE: staged_q.cond.gain_settle <= write_word_c[15:0];
        A_DET: begin
          staged_q.det.threshold   <= write_word_c[15:0];
          staged_q.det.plateau_min <= write_word_c[23:16];
        end
        A_EST_CTRL: begin
          staged_q.est.window_enable <= write_word_c[0];
          staged_q.est.weak_shift    <= write_word_c[15:8];
        end
        A_EST_BETA: begin
          staged_q.est.im_beta_max <= write_word_c[15:0];
          staged_q.est.image_max   <= write_word_c[31:16];
        end
        A_EST_CHECK: begin
          staged_q.est.spread_max <= write_word_c[15:0];
          staged_q.est.offset_max <= write_word_c[31:16];
        end
        A_FRAME: begin
          staged_q.ctrl.n_data   <= write_word_c[10:0];
          staged_q.ctrl.mod_mask <= write_word_c[21:16];
          staged_q.ctrl.backoff  <= write_word_c[31:24];
        end
        A_LIMITS: begin
          staged_q.ctrl.holdover_max   <= write_word_c[3:0];
          staged_q.ctrl.hdr_fail_max   <= write_word_c[7:4];
          staged_q.ctrl.evm_loss_count <= write_word_c[15:8];
        end
        A_WATCHDOG:    staged_q.ctrl.watchdog <= write_word_c[23:0];
        A_EQ_EVM: begin
          staged_q.eq.evm_erase <= write_word_c[15:0];
          staged_q.eq.evm_loss  <= write_word_c[31:16];
        end
        A_EQ_LOOP: begin
          staged_q.eq.min_pilots    <= write_word_c[5:0];
          staged_q.eq.loop_kp       <= write_word_c[12:8];
          staged_q.eq.loop_ki       <= write_word_c[20:16];
          staged_q.eq.smooth_enable <= write_word_c[24];
        end
        A_EQ_TIMING: begin
          staged_q.eq.timing_enable <= write_word_c[0];
          staged_q.eq.timing_kt     <= write_word_c[7:4];
          staged_q.eq.timing_kr     <= write_word_c[11:8];
        end
        A_DMP: begin
          staged_q.dmp.llr_scale <= write_word_c[7:0];
          staged_q.dmp.dc_guard  <= write_word_c[11:8];
        end
        default:       ;
      endcase
    end
  end

  // ==========================================================================
  // Shadow copy
  // ==========================================================================

  // The copy takes the staged value from before a write in the same cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= cfg_reset();
    end else if (ctrl_regs_sf_boundary || ctrl_regs_apply_now) begin
      active_q <= staged_q;
    end
  end

  always_comb begin
    regs_cfg             = active_q;
    regs_cfg.ctrl.enable = enable_q;
  end

  // ==========================================================================
  // Copies by superframe
  // ==========================================================================

  // The schedule reports a superframe one cycle after creating it, so the
  // copy is taken from the active value of the creation cycle, the one that
  // gave the superframe its N_data.
  localparam cfg_t CFG_RESET = cfg_reset();

  cfg_eq_t  [SF_CFGS-1:0] sf_eq_q;
  cfg_dmp_t [SF_CFGS-1:0] sf_dmp_q;
  cfg_eq_t                created_eq_q;
  cfg_dmp_t               created_dmp_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      created_eq_q  <= CFG_RESET.eq;
      created_dmp_q <= CFG_RESET.dmp;
    end else begin
      created_eq_q  <= active_q.eq;
      created_dmp_q <= active_q.dmp;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sf_eq_q  <= {SF_CFGS{CFG_RESET.eq}};
      sf_dmp_q <= {SF_CFGS{CFG_RESET.dmp}};
    end else if (ctrl_regs_sf_created) begin
      sf_eq_q[ctrl_regs_sf_created_seq[SF_CFG_W-1:0]]  <= created_eq_q;
      sf_dmp_q[ctrl_regs_sf_created_seq[SF_CFG_W-1:0]] <= created_dmp_q;
    end
  end

  assign regs_sf_eq = sf_eq_q;
  assign regs_sf_dmp = sf_dmp_q;

  assign regs_soft_rst = soft_rst_q;

  // The value that SOFT_RST takes at the next rising edge. The reset release
  // of the top level reads it, so that a write that sets the bit holds the
  // data path in reset from the edge that completes it. In reset neither a
  // write nor the bit is set, so it is low there.
  assign regs_soft_rst_next = (write_c && s_apb_paddr == A_CTRL) ? write_word_c[1] : soft_rst_q;

  // ==========================================================================
  // Events, counters and log
  // ==========================================================================

  logic [EVENTS-1:0] event_c;
  logic [STEP_W-1:0] sat_step_c;

  always_comb begin
    sat_step_c = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      sat_step_c = sat_step_c + STEP_W'(unit_regs_events.sat_lanes[lane]);
    end
    event_c                        = '0;
    event_c[EV_SAT]                = |unit_regs_events.sat_lanes;
    event_c[EV_GAIN_STEP]          = unit_regs_events.gain_step;
    event_c[EV_SYNC_FOUND]         = unit_regs_events.sync_found;
    event_c[EV_EST_DONE]           = unit_regs_events.est_done;
    event_c[EV_EST_REJECTED]       = unit_regs_events.est_rejected;
    event_c[EV_DLY_CORRECTED]      = unit_regs_events.dly_corrected;
    event_c[EV_DLY_UNCORRECTABLE]  = unit_regs_events.dly_uncorrectable;
    event_c[EV_FFT_OVERFLOW]       = unit_regs_events.fft_overflow;
    event_c[EV_CH_CORRECTED]       = unit_regs_events.ch_corrected;
    event_c[EV_CH_UNCORRECTABLE]   = unit_regs_events.ch_uncorrectable;
    event_c[EV_CH_REFRESH_SKIPPED] = unit_regs_events.ch_refresh_skipped;
    event_c[EV_SYM_ERASED]         = unit_regs_events.sym_erased;
    event_c[EV_HDR_OK]             = unit_regs_events.hdr_ok;
    event_c[EV_HDR_FAIL]           = unit_regs_events.hdr_fail;
    event_c[EV_SLIP]               = unit_regs_events.slip;
    event_c[EV_SYM_DELIVERED]      = unit_regs_events.sym_delivered;
    event_c[EV_SYM_DROPPED]        = unit_regs_events.sym_dropped;
    event_c[EV_LOCK_LOST]          = unit_regs_events.lock_lost;
    event_c[EV_WATCHDOG]           = unit_regs_events.watchdog;
    event_c[EV_WIN_DROPPED]        = ctrl_regs_win_dropped;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_q      <= '0;
      event_step_q <= '0;
    end else begin
      event_q <= event_c;
      for (int unsigned i = 0; i < EVENTS; i++) begin
        event_step_q[i] <= (i == EV_SAT) ? sat_step_c : STEP_W'(event_c[i]);
      end
    end
  end

  always_comb begin
    count_clear_c = '0;
    for (int unsigned i = 0; i < EVENTS; i++) begin
      count_clear_c[i] = write_c && s_apb_paddr == A_COUNT_BASE + 12'(4 * i);
    end
    log_pop_c = read_c && s_apb_paddr == A_LOG_DATA && read_data_q[31];
  end

  amr_regs_counters #(
      .COUNT (EVENTS),
      .STEP_W(STEP_W)
  ) u_counters (
      .clk            (clk),
      .rst_n          (rst_n),
      .evt_count_step (event_step_q),
      .apb_count_clear(count_clear_c),
      .count_apb_value(count_value)
  );

  amr_regs_log #(
      .TYPES (EVENTS),
      .DEPTH (LOG_DEPTH),
      .TYPE_W(LOG_TYPE_W),
      .SEQ_W (SF_SEQ_W)
  ) u_log (
      .clk             (clk),
      .rst_n           (rst_n),
      .evt_log_event   (event_q & LOG_MASK),
      .evt_log_sf_seq  (ctrl_regs_status.sf_seq),
      .apb_log_pop     (log_pop_c),
      .log_apb_valid   (log_valid),
      .log_apb_type    (log_type),
      .log_apb_sf_seq  (log_sf_seq),
      .log_apb_level   (log_level),
      .log_apb_overflow(log_overflow)
  );

  // ==========================================================================
  // Interrupts
  // ==========================================================================

  // A bit set by an event in the cycle software clears it stays set.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q   <= '0;
      log_overflow_q <= 1'b0;
      regs_irq       <= 1'b0;
    end else begin
      logic [IRQ_BITS-1:0] clear;
      logic [IRQ_BITS-1:0] set;
      clear = '0;
      if (write_c && s_apb_paddr == A_IRQ_STATUS) begin
        clear = s_apb_pwdata[IRQ_BITS-1:0] & strobe_mask_c[IRQ_BITS-1:0];
      end
      set = {log_overflow, event_q};
      irq_status_q <= (irq_status_q & ~clear) | set;
      regs_irq     <= |(irq_status_q & irq_enable_q);
      if (log_overflow) begin
        log_overflow_q <= 1'b1;
      end else if (write_c && s_apb_paddr == A_LOG_STATUS && s_apb_pstrb[1]
                   && s_apb_pwdata[8]) begin
        log_overflow_q <= 1'b0;
      end
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^{s_apb_pprot, IRQ_LOG_OVERFLOW[0],
                           ctrl_regs_sf_created_seq[SF_SEQ_W-1:SF_CFG_W]};

endmodule
