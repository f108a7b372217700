// Stand-in for top_corner_mon in the netlist builds, which have no inner signals
module top_corner_off;

  function automatic longint unsigned count(input string name);
    $fatal(1, "top_corner_off: corner case %s is not counted on a netlist", name);
    return 0;
  endfunction

  function automatic logic seen(input string name);
    $fatal(1, "top_corner_off: corner case %s is not counted on a netlist", name);
    return 1'b0;
  endfunction

endmodule
