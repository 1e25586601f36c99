// ============================================================================
// tb.sv : RAM wrappers against a word model
// ============================================================================

module tb;

  localparam int unsigned CONFIGS = 4;
  localparam int unsigned DEPTH_LIST[CONFIGS] = '{64, 1152, 32, 300};
  localparam int unsigned WIDTH_LIST[CONFIGS] = '{32, 50, 16, 40};
  localparam bit DUAL_LIST[CONFIGS] = '{0, 0, 1, 1};
  localparam int unsigned CYCLES = 20000;
  localparam int unsigned BATCH = 500;

  logic clk;
  bit [CONFIGS-1:0] done;
  int unsigned errors;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Rates are drawn once per batch and the accesses inside a batch come
  // from $urandom, because randomize() is slow in some simulators.
  class ram_step;
    rand int unsigned write_weight;
    rand int unsigned read_weight;
    rand int unsigned same_weight;
    int unsigned      depth;
    bit               write;
    bit               read;
    int unsigned      waddr;
    int unsigned      raddr;

    constraint c_weights {
      write_weight inside {[10 : 90]};
      read_weight inside {[10 : 90]};
      same_weight inside {[0 : 40]};
    }

    // Some reads hit the word written in the same cycle
    function void next();
      write = $urandom_range(99) < write_weight;
      read  = $urandom_range(99) < read_weight;
      waddr = $urandom_range(depth - 1);
      raddr = $urandom_range(99) < same_weight ? waddr : $urandom_range(depth - 1);
    endfunction
  endclass

  for (genvar c = 0; c < CONFIGS; c++) begin : g_config
    localparam int unsigned DEPTH = DEPTH_LIST[c];
    localparam int unsigned WIDTH = WIDTH_LIST[c];
    localparam int unsigned ADDR_W = $clog2(DEPTH);

    logic              we;
    logic              re;
    logic [ADDR_W-1:0] waddr;
    logic [ADDR_W-1:0] raddr;
    logic [ WIDTH-1:0] wdata;
    logic [ WIDTH-1:0] rdata;

    // ========================================================================
    // Device
    // ========================================================================

    if (!DUAL_LIST[c]) begin : g_sp
      amr_ram_sp #(
          .DEPTH(DEPTH),
          .WIDTH(WIDTH)
      ) u_ram (
          .clk  (clk),
          .en   (we || re),
          .we   (we),
          .addr (we ? waddr : raddr),
          .wdata(wdata),
          .rdata(rdata)
      );
    end else begin : g_dual
      amr_ram_1r1w #(
          .DEPTH(DEPTH),
          .WIDTH(WIDTH)
      ) u_ram (
          .clk  (clk),
          .we   (we),
          .waddr(waddr),
          .wdata(wdata),
          .re   (re),
          .raddr(raddr),
          .rdata(rdata)
      );
    end

    // ========================================================================
    // Traffic and model
    // ========================================================================

    logic        [WIDTH-1:0] model          [int unsigned];
    logic        [WIDTH-1:0] expected;
    bit                      expected_known;
    int unsigned             reads;

    initial begin
      ram_step step;
      step = new();
      step.depth = DEPTH;
      we = 1'b0;
      re = 1'b0;
      waddr = '0;
      raddr = '0;
      wdata = '0;
      expected_known = 1'b0;

      // Fill every word so that reads are defined
      for (int unsigned a = 0; a < DEPTH; a++) begin
        @(negedge clk);
        we = 1'b1;
        waddr = ADDR_W'(a);
        for (int unsigned i = 0; i < WIDTH; i++) wdata[i] = 1'($urandom);
        model[a] = wdata;
      end

      for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
        @(negedge clk);

        // The output holds the last word read until the next read.
        if (expected_known && rdata !== expected) begin
          $error("config %0d: read %h, expected %h", c, rdata, expected);
          errors++;
        end

        if (cycle % BATCH == 0 && !step.randomize()) $fatal(1, "randomize failed");
        step.next();
        we = step.write;
        re = step.read && (DUAL_LIST[c] || !step.write);
        waddr = ADDR_W'(step.waddr);
        raddr = ADDR_W'(step.raddr);
        for (int unsigned i = 0; i < WIDTH; i++) wdata[i] = 1'($urandom);

        // A read of the word written in the same cycle returns the old data.
        if (re) begin
          expected = model[step.raddr];
          expected_known = 1'b1;
          reads++;
        end
        if (we) model[step.waddr] = wdata;
      end
      @(negedge clk);
      we = 1'b0;
      re = 1'b0;
      $display("config %0d (%0d x %0d, %s): %0d reads", c, DEPTH, WIDTH,
               DUAL_LIST[c] ? "1r1w" : "single port", reads);
      done[c] = 1'b1;
    end
  end

  // ==========================================================================
  // Mapping and fault injection
  // ==========================================================================

  // The large arrays must be on macros. A flipped bit in a macro must show
  // on the next read of its word.
  localparam int unsigned SP_W = WIDTH_LIST[1];
  localparam int unsigned RF_W = WIDTH_LIST[3];

  initial begin
    logic        [SP_W-1:0] sp_before;
    logic        [RF_W-1:0] rf_before;
    int unsigned            rf_addr;
    wait (&done);
    $display("large single port: macro %0d in %0d x %0d tiles",
             g_config[1].g_sp.u_ram.g_macro.MACRO, g_config[1].g_sp.u_ram.g_macro.ROWS,
             g_config[1].g_sp.u_ram.g_macro.COLS);
    $display("small arrays in flops: %0d and %0d words", $size(
                                                             g_config[0].g_sp.u_ram.g_flops.mem_q),
             $size(g_config[2].g_dual.u_ram.g_flops.mem_q));
    $display("large 1r1w: macro %0d in %0d x %0d tiles", g_config[3].g_dual.u_ram.g_macro.MACRO,
             g_config[3].g_dual.u_ram.g_macro.ROWS, g_config[3].g_dual.u_ram.g_macro.COLS);

    sp_before = g_config[1].model[5];
    g_config[1].g_sp.u_ram.g_macro.g_row[0].g_col[0].u_tile.g_macro.u_macro.flip_bit(5, 3);
    rf_addr   = 1 << g_config[3].g_dual.u_ram.g_macro.MACRO_AW;
    rf_before = g_config[3].model[rf_addr];
    g_config[3].g_dual.u_ram.g_macro.g_row[1].g_col[0].u_tile.g_macro.u_macro.flip_bit(0, 0);

    @(negedge clk);
    g_config[1].re = 1'b1;
    g_config[1].raddr = 5;
    g_config[3].re = 1'b1;
    g_config[3].raddr = 9'(rf_addr);
    @(negedge clk);
    g_config[1].re = 1'b0;
    g_config[3].re = 1'b0;
    if (g_config[1].rdata !== (sp_before ^ (SP_W'(1) << 3))) begin
      $error("single port: flipped bit not seen, read %h, stored %h", g_config[1].rdata, sp_before);
      errors++;
    end
    if (g_config[3].rdata !== (rf_before ^ RF_W'(1))) begin
      $error("1r1w: flipped bit not seen, read %h, stored %h", g_config[3].rdata, rf_before);
      errors++;
    end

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
