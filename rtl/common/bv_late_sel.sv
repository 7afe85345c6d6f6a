// Select by a signal that arrives late from another unit, such as a bank read grant, the
// scoreboard's answer or commit's abort. Synthesis keeps this module whole, so the select stays
// the last gate in front of its result. Without the boundary the mapper sees the select as an
// early input and may fold it back into the logic that forms the two candidates.
(* keep_hierarchy *)
module bv_late_sel #(
    parameter type data_t = logic
) (
    input  logic  sel_i,
    input  data_t one_i,
    input  data_t zero_i,
    output data_t out_o
);

  assign out_o = sel_i ? one_i : zero_i;

endmodule
