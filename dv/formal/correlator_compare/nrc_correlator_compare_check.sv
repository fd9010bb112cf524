// =============================================================================
// nrc_correlator_compare_check.sv : saturation reference of two correlators
// =============================================================================

module nrc_correlator_compare_check (
    input logic signed [63:0] value_i
);

  // The correlators are left unconnected. They only lend their functions.
  nrc_correlator u_design ();
  nrc_correlator_mutant u_mutant ();

  // The value is wider than the correlator's clean_t and is truncated at the
  // call, so every clean value is tried.
  always_comb begin
    assert (u_design.sat_compare(value_i) == u_mutant.sat_compare(value_i));
  end

endmodule
