// Age check of a held timestamp against the block timestamp, (now - then) mod 2^16 at
// StaleTicks or more. It is its own module, kept whole by synthesis, because the block
// timestamp reaches some units late in the cycle and a flat netlist maps the compare to a
// ripple borrow chain that is only short enough when the compare is timed on its own.
(* keep_hierarchy *)
module bmb_ts_age
  import bmb_pkg::*;
(
    input  logic [TsBits-1:0] now_i,
    input  logic [TsBits-1:0] then_i,
    output logic              aged_o
);

  assign aged_o = ts_aged(now_i, then_i);

endmodule
