// Packet trace file of the top testbench

package tb_top_trace_pkg;

  int handle = 0;
  bit checked = 0;

  // Open the trace named by +trace=FILE once, or give 0 without it
  function automatic int file();
    string name;
    if (!checked) begin
      checked = 1;
      if ($value$plusargs("trace=%s", name)) begin
        handle = $fopen(name, "w");
        if (handle == 0) $fatal(1, "cannot open the trace file %s", name);
        $display("packet trace in %s", name);
      end
    end
    return handle;
  endfunction

endpackage
