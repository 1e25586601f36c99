// ============================================================================
// amr_tb_agents.svh : converter driver, radio stub, APB driver, stream monitor
// ============================================================================

typedef virtual amr_tb_if amr_tb_vif;

// ============================================================================
// Cycle count
// ============================================================================

// The count rises at each rising edge. Every testbench process drives and
// waits on the falling edge, where the count is settled, so that no process
// races the count or the design's flops. Monitors that sample on the rising
// edge take the interface's own count instead.
class amr_tb_clock;
  amr_tb_vif vif;
  longint    cycle;

  function new(amr_tb_vif vif);
    this.vif = vif;
    cycle = 0;
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      cycle++;
    end
  endtask

  task wait_cycles(longint n);
    repeat (n) @(negedge vif.clk);
  endtask

  task wait_until(longint c);
    while (cycle < c) @(negedge vif.clk);
  endtask
endclass

// ============================================================================
// Converter driver
// ============================================================================

typedef class amr_tb_radio;

class amr_tb_driver;
  amr_tb_vif   vif;
  amr_tb_clock clock;
  amr_tb_radio radio;
  longint      start_cycle = -1;
  bit          playing;

  function new(amr_tb_vif vif, amr_tb_clock clock);
    this.vif   = vif;
    this.clock = clock;
  endfunction

  task idle();
    vif.adc_rx_i   = '0;
    vif.adc_rx_q   = '0;
    vif.adc_rx_ovr = '0;
  endtask

  task next_beat();
    @(negedge vif.clk);
    if (radio != null && radio.running) radio.wait_tick();
  endtask

  // Sample 8c + l of the stream goes to lane l in cycle start_cycle + c. A
  // gain step of the radio converts the samples again, and the stream keeps
  // what was driven.
  task play(amr_model_stream st);
    longint total = (st.length + LANES - 1) / LANES;
    playing = 1;
    next_beat();
    start_cycle = clock.cycle + 1;
    for (longint c = 0; c < total; c++) begin
      logic [LANES-1:0][ADC_W-1:0] lane_i;
      logic [LANES-1:0][ADC_W-1:0] lane_q;
      logic [LANES-1:0]            lane_ovr;
      real                         gain = (radio != null) ? radio.gain() : 1.0;
      lane_i   = '0;
      lane_q   = '0;
      lane_ovr = '0;
      for (int l = 0; l < LANES; l++) begin
        longint n = c * LANES + l;
        if (n < st.length) begin
          if (gain != 1.0) st.reconvert(n, gain);
          lane_i[l]   = ADC_W'(st.adc_i[n]);
          lane_q[l]   = ADC_W'(st.adc_q[n]);
          lane_ovr[l] = st.ovr[n];
        end
      end

      // One write a port and cycle, which the coverage build needs
      vif.adc_rx_i   = lane_i;
      vif.adc_rx_q   = lane_q;
      vif.adc_rx_ovr = lane_ovr;
      next_beat();
    end
    idle();
    playing = 0;
  endtask

  function longint cycle_of(longint sample);
    return start_cycle + sample / LANES;
  endfunction

  function longint sample_at(longint cycle);
    return (cycle - start_cycle) * LANES;
  endfunction
endclass

// ============================================================================
// Radio
// ============================================================================

// Each step is acknowledged 0 to 30 cycles after the request is seen, and
// with apply_steps set it scales the whole converter input, DC offset
// included, by exactly 2 from the beat that is sampled with the
// acknowledge. The driver waits for the radio's decision in every cycle, so
// that a step and the beat it first touches cannot race.
class amr_tb_radio;
  localparam int LATENCY_MAX = 30;

  amr_tb_vif   vif;
  amr_tb_clock clock;
  amr_rng      rng;
  bit          apply_steps;
  bit          running;
  longint      tick_cycle         = -1;
  int          gain_steps;
  real         gain_db;
  longint      request_cycle [$];
  bit          request_down  [$];
  longint      step_cycle    [$];
  bit          step_down     [$];
  real         step_gain_db  [$];
  int          errors;

  // Handshake
  int          wait_left          = -1;
  bit          served;
  bit          down;

  function new(amr_tb_vif vif, amr_tb_clock clock, longint unsigned seed);
    this.vif = vif;
    this.clock = clock;
    rng = new(seed);
  endfunction

  task run();
    vif.radio_rx_gain_ack = 1'b0;
    running = 1;
    forever begin
      @(negedge vif.clk);
      tick();
    end
  endtask

  function void tick();
    vif.radio_rx_gain_ack = 1'b0;
    tick_cycle = clock.cycle;
    if (vif.rst_n !== 1'b1) begin
      wait_left = -1;
      served = 0;
      return;
    end

    // New request, or the open one still held
    if (wait_left < 0) begin
      if (vif.rx_radio_gain_req !== 1'b1) begin
        served = 0;
        return;
      end
      if (served) return;
      down = vif.rx_radio_gain_down;
      request_cycle.push_back(clock.cycle);
      request_down.push_back(down);
      wait_left = rng.range(0, LATENCY_MAX);
    end else if (vif.rx_radio_gain_req !== 1'b1 || vif.rx_radio_gain_down !== down) begin
      errors++;
      $error("radio: gain request withdrawn or changed before its acknowledge at cycle %0d",
             clock.cycle);
      wait_left = -1;
      return;
    end else wait_left--;

    // Acknowledge, with the step on the beat sampled in the same cycle
    if (wait_left == 0) begin
      vif.radio_rx_gain_ack = 1'b1;
      wait_left = -1;
      served = 1;
      if (apply_steps) begin
        gain_steps += down ? -1 : 1;
        gain_db = 20.0 * $log10(2.0) * gain_steps;
      end
      step_cycle.push_back(clock.cycle + 1);
      step_down.push_back(down);
      step_gain_db.push_back(gain_db);
    end
  endfunction

  // Waits for this cycle's decision
  task wait_tick();
    wait (tick_cycle == clock.cycle);
  endtask

  function real gain();
    return $pow(2.0, gain_steps);
  endfunction
endclass

// ============================================================================
// APB driver
// ============================================================================

class amr_tb_apb;
  amr_tb_vif   vif;
  amr_tb_clock clock;
  int          errors;
  int          max_wait = 16;
  bit          busy;

  function new(amr_tb_vif vif);
    this.vif = vif;
  endfunction

  task idle();
    vif.s_apb_psel    = 1'b0;
    vif.s_apb_penable = 1'b0;
    vif.s_apb_pwrite  = 1'b0;
    vif.s_apb_paddr   = '0;
    vif.s_apb_pwdata  = '0;
    vif.s_apb_pstrb   = '0;
    vif.s_apb_pprot   = '0;
  endtask

  // The setup phase goes out on the next falling edge. With now set it goes
  // out on the falling edge the caller has just seen, so that a test can
  // place an access in the first cycle after a reset. PREADY and the read
  // data are sampled on the rising edge that completes the access.
  task access (bit write, logic [11:0] addr, logic [31:0] wdata, output logic [31:0] rdata,
               output bit slverr, input bit now = 0);
    int waited = 0;
    while (busy) @(negedge vif.clk);
    busy = 1;
    if (!now) @(negedge vif.clk);
    vif.s_apb_psel    = 1'b1;
    vif.s_apb_penable = 1'b0;
    vif.s_apb_pwrite  = write;
    vif.s_apb_paddr   = addr;
    vif.s_apb_pwdata  = wdata;
    vif.s_apb_pstrb   = write ? 4'hF : 4'h0;
    @(negedge vif.clk);
    vif.s_apb_penable = 1'b1;
    forever begin
      @(posedge vif.clk);
      if (vif.s_apb_pready === 1'b1) break;
      if (++waited > max_wait) begin
        errors++;
        $error("apb: no PREADY within %0d cycles at address 0x%03h", max_wait, addr);
        break;
      end
    end
    rdata  = vif.s_apb_prdata;
    slverr = vif.s_apb_pslverr;
    @(negedge vif.clk);
    idle();
    busy = 0;
  endtask

  task write(logic [11:0] addr, logic [31:0] data, input bit now = 0);
    logic [31:0] rdata;
    bit          slverr;
    access (1, addr, data, rdata, slverr, now);
    if (slverr) begin
      errors++;
      $error("apb: PSLVERR on write of 0x%08h to 0x%03h", data, addr);
    end
  endtask

  task read(logic [11:0] addr, output logic [31:0] data, input bit now = 0);
    bit slverr;
    access (0, addr, '0, data, slverr, now);
    if (slverr) begin
      errors++;
      $error("apb: PSLVERR on read of 0x%03h", addr);
    end
    if ($isunknown(data)) begin
      errors++;
      $error("apb: unknown read data 0x%08h from 0x%03h", data, addr);
    end
  endtask
endclass

// ============================================================================
// Output stream monitor
// ============================================================================

typedef enum int {
  READY_ALWAYS,
  READY_RANDOM,
  READY_STALLS
} ready_mode_e;

class amr_tb_packet;
  logic   [AXIS_DATA_W-1:0] data        [$];
  logic   [AXIS_USER_W-1:0] user        [$];
  longint                   first_cycle;
  longint                   last_cycle;

  function axis_user_t info(int beat = 0);
    return axis_user_t'(user[beat]);
  endfunction

  function int llr(int j);
    logic [LLR_W-1:0] v = data[j/LLRS_PER_BEAT][LLR_W*(j%LLRS_PER_BEAT)+:LLR_W];
    return $signed(v);
  endfunction

  function bit erased(int j);
    return user[j/LLRS_PER_BEAT][j%LLRS_PER_BEAT];
  endfunction
endclass

class amr_tb_monitor;
  amr_tb_vif    vif;
  amr_tb_clock  clock;
  amr_rng       rng;
  ready_mode_e  mode                 = READY_ALWAYS;
  int           ready_percent        = 70;
  int           stall_max            = 600;
  longint       stall_from      [$];
  longint       stall_len       [$];
  amr_tb_packet done            [$];
  amr_tb_packet open;
  longint       beats;
  longint       last_beat_cycle;
  int           stall_left;

  function new(amr_tb_vif vif, amr_tb_clock clock, longint unsigned seed);
    this.vif = vif;
    this.clock = clock;
    rng = new(seed);
  endfunction

  function bit forced_stall();
    foreach (stall_from[i])
    if (clock.cycle >= stall_from[i] && clock.cycle < stall_from[i] + stall_len[i]) return 1;
    return 0;
  endfunction

  function bit next_ready();
    if (forced_stall()) return 0;
    case (mode)
      READY_ALWAYS: return 1;
      READY_RANDOM: return rng.range(0, 99) < ready_percent;
      default: begin
        if (stall_left > 0) begin
          stall_left--;
          return 0;
        end
        if (rng.range(0, 999) < 2) stall_left = rng.range(50, stall_max);
        return rng.range(0, 99) < ready_percent;
      end
    endcase
  endfunction

  // TREADY held low for a number of cycles from a given cycle on
  function void stall(longint from, longint cycles);
    stall_from.push_back(from);
    stall_len.push_back(cycles);
  endfunction

  // A packet cut by rst_n is closed here so that the scoreboard sees it
  function void cut();
    if (open != null) begin
      open.last_cycle = clock.cycle;
      done.push_back(open);
      open = null;
    end
  endfunction

  task run();
    vif.m_axis_tready = 1'b0;
    fork
      drive_ready();
      collect();
    join
  endtask

  task drive_ready();
    forever begin
      @(negedge vif.clk);
      vif.m_axis_tready = next_ready();
    end
  endtask

  // The interface count lags the class count by one on the rising edge
  task collect();
    forever begin
      @(posedge vif.clk);
      if (vif.rst_n === 1'b1 && vif.m_axis_tvalid === 1'b1 && vif.m_axis_tready === 1'b1) begin
        longint now = vif.cycle_q + 1;
        if (open == null) begin
          open = new();
          open.first_cycle = now;
        end
        open.data.push_back(vif.m_axis_tdata);
        open.user.push_back(vif.m_axis_tuser);
        beats++;
        last_beat_cycle = now;
        if (vif.m_axis_tlast === 1'b1) begin
          open.last_cycle = now;
          done.push_back(open);
          open = null;
        end
      end
    end
  endtask
endclass
