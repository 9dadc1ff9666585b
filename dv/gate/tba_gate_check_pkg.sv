// Checks of a synthesized block's outputs from unknown state, shared by the gate-level reset tests.
package tba_gate_check_pkg;

  localparam int unsigned DATA_MAX_W = 128;

  // Unknown bits of one data output, printed when there are any
  function automatic int unsigned count_unknown(string name, logic [DATA_MAX_W-1:0] value,
                                                int unsigned width);
    int unsigned count = 0;
    for (int bit_index = 0; bit_index < width; bit_index++) begin
      if ($isunknown(value[bit_index])) count++;
    end
    if (count != 0) $display("  %s: %0d of %0d bits unknown", name, count, width);
    return count;
  endfunction

  // Control outputs that must be known in every check
  class control_check #(
      int unsigned N = 1
  );
    string       names         [N];
    int unsigned unknown_checks[N];  // checks that saw the output unknown
    int unsigned errors;
    int unsigned checked;

    function new(string control_names[N]);
      names = control_names;
      foreach (unknown_checks[index]) unknown_checks[index] = 0;
      errors  = 0;
      checked = 0;
    endfunction

    function void check_known(logic [N-1:0] control, string phase, int unsigned cycle);
      for (int index = 0; index < N; index++) begin
        if ($isunknown(control[index])) begin
          errors++;
          unknown_checks[index]++;
          if (errors <= 20)
            $error("%s, cycle %0d: %s is %b", phase, cycle, names[index], control[index]);
        end
      end
      checked++;
    endfunction

    // Valids of a bus master must be low in reset, not only known
    function void check_low(logic value, string what, int unsigned cycle);
      if (value !== 1'b0) begin
        errors++;
        $error("cycle %0d: %s is %b in reset", cycle, what, value);
      end
    endfunction

    // Summary, then the verdict: every check ran and none failed
    function void finish(int unsigned expected_checks);
      for (int index = 0; index < N; index++) begin
        if (unknown_checks[index] != 0) begin
          $display("%s unknown in %0d of %0d checks", names[index], unknown_checks[index], checked);
        end
      end
      if (checked != expected_checks) $fatal(1, "only %0d of the checks ran", checked);
      if (errors != 0) $fatal(1, "%0d unknown or wrong control outputs", errors);
      $display("%0d control outputs known over %0d cycles", N, checked);
      $display("RESULT: PASS");
    endfunction
  endclass

endpackage
