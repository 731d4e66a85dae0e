// ============================================================================
// fv_sched_needs.sv  Pick-table history needs for equivalence proofs
// ============================================================================

module fv_sched_needs
  import epm_pkg::*;
  import epm_sched_pkg::*;
(
    input  epm_col_gaps_t  i_gaps,
    input  epm_timing_t    i_timing,
    output epm_col_needs_t o_col_needs,
    output epm_act_needs_t o_act_needs
);

  // The scheduler uses these functions only through the two registers that
  // epm_sched_issue loads from them, so equal outputs here make that module
  // equal too.
  assign o_col_needs = epm_col_needs(i_gaps);
  assign o_act_needs = epm_act_needs(i_timing);

endmodule
