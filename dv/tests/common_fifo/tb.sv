// ============================================================================
// tb.sv : flop and RAM builds of amr_fifo against a queue
// ============================================================================

module tb;

  localparam int unsigned CONFIGS = 3;
  localparam int unsigned WIDTH_LIST[CONFIGS] = '{8, 72, 40};
  localparam int unsigned DEPTH_LIST[CONFIGS] = '{5, 100, 300};
  localparam int unsigned CYCLES = 30000;
  localparam int unsigned PHASE_CYCLES = 700;

  logic clk;
  logic rst_n;
  bit [CONFIGS-1:0] done;
  int unsigned errors;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // ==========================================================================
  // Traffic profile
  // ==========================================================================

  // Each phase draws its push and pop rates once and biases the FIFO toward
  // full, toward empty, or neither. Requests inside a phase come from
  // $urandom, because randomize() is slow in some simulators.
  class fifo_step;
    rand int unsigned phase;
    rand int unsigned push_weight;
    rand int unsigned pop_weight;
    bit               want_push;
    bit               want_pop;

    constraint c_bias {
      push_weight inside {[5 : 95]};
      pop_weight inside {[5 : 95]};
      phase == 0 -> push_weight > pop_weight + 30;
      phase == 1 -> pop_weight > push_weight + 30;
    }

    function void next();
      want_push = $urandom_range(99) < push_weight;
      want_pop  = $urandom_range(99) < pop_weight;
    endfunction
  endclass

  // ==========================================================================
  // One bench per configuration
  // ==========================================================================

  for (genvar c = 0; c < CONFIGS; c++) begin : g_config
    localparam int unsigned WIDTH = WIDTH_LIST[c];
    localparam int unsigned DEPTH = DEPTH_LIST[c];
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

    logic               push;
    logic [  WIDTH-1:0] wdata;
    logic               full;
    logic               pop;
    logic [  WIDTH-1:0] rdata;
    logic               empty;
    logic [COUNT_W-1:0] count;

    amr_fifo #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_dut (
        .clk  (clk),
        .rst_n(rst_n),
        .push (push),
        .wdata(wdata),
        .full (full),
        .pop  (pop),
        .rdata(rdata),
        .empty(empty),
        .count(count)
    );

    logic        [WIDTH-1:0] model [$];
    int unsigned             pops;
    int unsigned             fills;

    // Outputs are compared and inputs chosen on the falling edge.
    initial begin
      fifo_step step;
      step  = new();
      push  = 1'b0;
      pop   = 1'b0;
      wdata = '0;
      @(posedge rst_n);
      for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
        @(negedge clk);
        if (!rst_n) begin
          model.delete();
          push = 1'b0;
          pop  = 1'b0;
          continue;
        end

        if (count != COUNT_W'(model.size()) || empty != (model.size() == 0) ||
            full != (model.size() == DEPTH)) begin
          $error("config %0d: count %0d empty %b full %b, model holds %0d", c, count, empty, full,
                 model.size());
          errors++;
        end
        if (model.size() != 0 && rdata !== model[0]) begin
          $error("config %0d: head %h, expected %h", c, rdata, model[0]);
          errors++;
        end
        if (full) fills++;

        if (cycle % PHASE_CYCLES == 0 && !step.randomize() with {
              phase == (cycle / PHASE_CYCLES) % 3;
            })
          $fatal(1, "randomize failed");
        step.next();
        push = step.want_push && !full;
        pop  = step.want_pop && !empty;
        for (int unsigned i = 0; i < WIDTH; i++) begin
          wdata[i] = 1'($urandom);
        end
        if (pop) begin
          void'(model.pop_front());
          pops++;
        end
        if (push) model.push_back(wdata);
      end
      if (fills == 0 || pops < CYCLES / 8) begin
        $error("config %0d: traffic too thin (%0d pops, %0d cycles full)", c, pops, fills);
        errors++;
      end
      $display("config %0d (%0d x %0d): %0d pops, %0d cycles full", c, WIDTH, DEPTH, pops, fills);
      done[c] = 1'b1;
    end
  end

  // ==========================================================================
  // Resets
  // ==========================================================================

  // Reset is released on a rising edge so that the first falling edge after
  // it already pushes, and it is pulsed twice under traffic.
  initial begin
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (CYCLES / 3) @(posedge clk);
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    repeat (CYCLES / 3) @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    rst_n <= 1'b1;
  end

  initial begin
    wait (&done);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d errors", errors);
    end
    $finish;
  end

  initial begin
    repeat (4 * CYCLES) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

endmodule
