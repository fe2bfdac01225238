// =============================================================================
// tb_ram_model.sv : RAM behavioral models against the tiling reference
// =============================================================================

// The same shapes, stimulus and reference as tb_ram, built without
// AGT_ASAP7_MACROS, so the wrappers use the model that every other
// simulation uses.
module tb_ram_model;

  tb_ram u_shapes ();

endmodule
