package dgf_gls_pkg;

  // set by the shadow from the first cycle after reset
  bit running = 1'b0;

  // macro edges with unknown controls, before and after reset
  longint unsigned reset_unknown_controls = 0;
  longint unsigned late_unknown_controls = 0;
  string late_unknown_scope = "";

  function automatic void unknown_control(string scope);
    if (running) begin
      if (late_unknown_controls == 0) late_unknown_scope = scope;
      late_unknown_controls++;
    end else begin
      reset_unknown_controls++;
    end
  endfunction

endpackage
