// ============================================================================
// amr_arith_tb_pkg.sv : in-order scoreboard of the arithmetic unit tests
// ============================================================================

package amr_arith_tb_pkg;

  // Inputs wait in order for their results. A test extends the class with
  // its own check of one result.
  class amr_arith_board #(
      type T = longint unsigned
  );
    T            pending [$];
    int unsigned checked;
    int unsigned errors;

    function void fail(string text);
      $error("%s", text);
      errors++;
    endfunction

    // Takes the input of the next result, or fails where none is pending
    function bit take(output T p, input string orphan = "result with no input pending");
      if (pending.size() == 0) begin
        fail(orphan);
        return 0;
      end
      p = pending.pop_front();
      checked++;
      return 1;
    endfunction

    function void missing(string what = "results");
      if (pending.size() != 0) fail($sformatf("%0d %s missing", pending.size(), what));
    endfunction

    // No error, and more than least results checked
    function bit passed(int unsigned least);
      return errors == 0 && checked > least;
    endfunction
  endclass

endpackage
