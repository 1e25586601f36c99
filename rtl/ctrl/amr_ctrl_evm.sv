// ============================================================================
// amr_ctrl_evm.sv : EVM-loss results held for their header's verdict
// ============================================================================

module amr_ctrl_evm
  import amr_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  cfg_ctrl_t                   cfg,
    input  logic                        locked,
    input  logic                        eq_evm_valid,
    input  eq_status_t                  eq_evm_status,
    input  logic                        hdr_evm_valid,
    input  hdr_verdict_t                hdr_evm_verdict,
    input  logic                        state_evm_restart,
    input  logic         [SF_SEQ_W-1:0] state_evm_floor_sf,
    output logic                        evm_state_valid,
    output logic                        evm_state_loss,
    output logic         [SF_SEQ_W-1:0] evm_state_sf
);

  localparam int unsigned DEPTH = 4;
  localparam int unsigned TABLE_W = 2;
  localparam int unsigned TABLE = 1 << TABLE_W;

  typedef struct packed {
    logic                valid;
    logic                loss;
    logic [SF_SEQ_W-1:0] sf_seq;
  } entry_t;

  typedef struct packed {
    logic                valid;
    logic                ok;
    logic [SF_SEQ_W-1:0] sf_seq;
  } verdict_t;

  // ==========================================================================
  // Input register, data symbols with an EVM of their own only
  // ==========================================================================

  entry_t in_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_q <= '0;
    end else begin
      in_q.valid <= eq_evm_valid && eq_evm_status.desc.slot_type == SLOT_DATA &&
          !eq_evm_status.evm_none;
      in_q.loss <= eq_evm_status.evm_loss;
      in_q.sf_seq <= eq_evm_status.desc.sf_seq;
    end
  end

  // ==========================================================================
  // Verdicts of the latest superframes
  // ==========================================================================

  verdict_t [   TABLE-1:0] verdict_q;
  logic                    latest_valid_q;
  logic     [SF_SEQ_W-1:0] latest_sf_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verdict_q      <= '0;
      latest_valid_q <= 1'b0;
      latest_sf_q    <= '0;
    end else if (hdr_evm_valid) begin
      verdict_q[hdr_evm_verdict.sf_seq[TABLE_W-1:0]] <= '{
          1'b1,
          hdr_evm_verdict.ok,
          hdr_evm_verdict.sf_seq
      };
      latest_valid_q <= 1'b1;
      latest_sf_q <= hdr_evm_verdict.sf_seq;
    end
  end

  // A superframe is decided by its own verdict, or by a verdict of a later
  // superframe when its own never came. Such a header counts as failed.
  function automatic logic [1:0] decide(input verdict_t own, input logic latest_valid,
                                        input logic [SF_SEQ_W-1:0] latest_sf,
                                        input logic [SF_SEQ_W-1:0] sf_seq);
    logic [SF_SEQ_W-1:0] age;
    logic                known;
    logic                passed;
    age    = latest_sf - sf_seq;
    known  = (own.valid && own.sf_seq == sf_seq) || (latest_valid && !age[SF_SEQ_W-1]);
    passed = own.valid && own.sf_seq == sf_seq && own.ok;
    return {known, passed};
  endfunction

  // ==========================================================================
  // Results older than a late restart
  // ==========================================================================

  // After a late verdict the run restarts on the superframe whose sync was
  // confirmed, and results of earlier superframes still on their way are
  // discarded. The floor is dropped at the first result that passes it,
  // because later results come in order and the age would wrap.
  logic                floor_valid_q;
  logic [SF_SEQ_W-1:0] floor_sf_q;
  logic [SF_SEQ_W-1:0] floor_age;
  logic                in_old;

  assign floor_age = in_q.sf_seq - floor_sf_q;
  assign in_old    = floor_valid_q && floor_age[SF_SEQ_W-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      floor_valid_q <= 1'b0;
      floor_sf_q    <= '0;
    end else if (!locked) begin
      floor_valid_q <= 1'b0;
    end else if (state_evm_restart) begin
      floor_valid_q <= 1'b1;
      floor_sf_q    <= state_evm_floor_sf;
    end else if (in_q.valid && !in_old) begin
      floor_valid_q <= 1'b0;
    end
  end

  // ==========================================================================
  // Queue in arrival order
  // ==========================================================================

  entry_t [DEPTH-1:0] queue_q;
  logic   [      1:0] head_decision;
  logic   [      1:0] in_decision;
  logic               head_out;
  logic               in_out;
  logic               push;
  logic               counted;

  assign head_decision = decide(
      verdict_q[queue_q[0].sf_seq[TABLE_W-1:0]], latest_valid_q, latest_sf_q, queue_q[0].sf_seq
  );
  assign in_decision = decide(
      verdict_q[in_q.sf_seq[TABLE_W-1:0]], latest_valid_q, latest_sf_q, in_q.sf_seq
  );

  // Only the head leaves while the queue holds results, so order is kept.
  always_comb begin
    head_out = queue_q[0].valid && head_decision[1];
    in_out   = in_q.valid && !in_old && !queue_q[0].valid && in_decision[1];
    push     = in_q.valid && !in_old && !in_out;
    if (head_out) begin
      counted = cfg.hdr_fail_max == '0 || head_decision[0];
    end else begin
      counted = cfg.hdr_fail_max == '0 || in_decision[0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_q <= '0;
    end else if (!locked || state_evm_restart) begin
      queue_q <= '0;
    end else begin
      entry_t [DEPTH-1:0] next;
      logic               placed;
      next = queue_q;
      if (head_out) begin
        next = {entry_t'('0), queue_q[DEPTH-1:1]};
      end
      placed = 1'b0;
      for (int unsigned i = 0; i < DEPTH; i++) begin
        if (push && !placed && !next[i].valid) begin
          next[i] = in_q;
          placed  = 1'b1;
        end
      end
      queue_q <= next;
    end
  end

  assign evm_state_valid = locked && !state_evm_restart && (head_out || in_out) && counted;
  assign evm_state_loss  = head_out ? queue_q[0].loss : in_q.loss;
  assign evm_state_sf    = head_out ? queue_q[0].sf_seq : in_q.sf_seq;

  logic unused_signals;
  assign unused_signals = ^{eq_evm_status, hdr_evm_verdict, cfg};

endmodule
