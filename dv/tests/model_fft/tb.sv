// ============================================================================
// tb.sv : model FFT vectors for comparison with NumPy
// ============================================================================

module tb;
  import amr_model_pkg::*;

  localparam string DIR = "build/sim/model_fft";
  localparam int SIZES[3] = '{2048, 256, 8};

  initial begin : main
    automatic amr_rng rng = new(7);
    int fd_in, fd_out;
    cplx_r x[], y[];

    fd_in  = $fopen({DIR, "/fft_in.txt"}, "w");
    fd_out = $fopen({DIR, "/fft_out.txt"}, "w");
    if (fd_in == 0 || fd_out == 0) $fatal(1, "cannot write vectors into %s", DIR);

    // Random, single-tone and impulse vectors of each size, forward and inverse
    foreach (SIZES[s]) begin
      for (int v = 0; v < 4; v++) begin
        automatic int n = SIZES[s];
        automatic bit inverse = v[0];
        x = new[n];
        foreach (x[i]) begin
          case (v)
            0, 1: x[i] = rng.cgauss(1.0e6);
            2: x[i] = c_scale(c_expj(2.0 * PI * 37.25 * i / n), 1000.0);
            default: x[i] = (i == 3) ? c_make(2047.0, -2048.0) : c_make(0.0, 0.0);
          endcase
        end
        y = x;
        amr_fft::transform(y, inverse);
        $fdisplay(fd_in, "%0d %0d", n, inverse);
        $fdisplay(fd_out, "%0d %0d", n, inverse);
        foreach (x[i]) begin
          $fdisplay(fd_in, "%.17e %.17e", x[i].re, x[i].im);
          $fdisplay(fd_out, "%.17e %.17e", y[i].re, y[i].im);
        end
      end
    end
    $fclose(fd_in);
    $fclose(fd_out);
    $display("TEST PASSED");
    $finish;
  end

  initial begin : watchdog
    #1ms;
    $fatal(1, "watchdog");
  end
endmodule
