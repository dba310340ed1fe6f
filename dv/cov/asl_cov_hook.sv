// ============================================================================
// asl_cov_hook.sv : writes Verilator coverage data when a model is finalized
// ============================================================================
// Bound into the coverage builds only. The file named by ASL_COV_FILE (else
// the context's coverage file) is written from every hook's final block; the
// static pointer keeps it to one write per context. A bound module that is
// absent from a build adds nothing, and one that sits below the top adds a
// hook per instance that finds the context already written.

/* verilator coverage_off */
module asl_cov_hook;
  final $c("{ static VerilatedContext* s_written = nullptr;",
           "  VerilatedContext* const c = vlSymsp->_vm_contextp__;",
           "  if (c != s_written) { s_written = c;",
           "    const char* p = std::getenv(\"ASL_COV_FILE\");",
           "    c->coveragep()->write(p && *p ? std::string(p) : c->coverageFilename()); } }");
endmodule
/* verilator coverage_on */

// -------------------------------------------------------------- unit-test tops and asl_top
bind asl_top      asl_cov_hook u_asl_cov_hook ();
bind asl_age      asl_cov_hook u_asl_cov_hook ();
bind asl_chg      asl_cov_hook u_asl_cov_hook ();
bind asl_chg_mod  asl_cov_hook u_asl_cov_hook ();
bind asl_chg_wsel asl_cov_hook u_asl_cov_hook ();
bind asl_chg_wsum asl_cov_hook u_asl_cov_hook ();
bind asl_csr      asl_cov_hook u_asl_cov_hook ();
bind asl_ctb      asl_cov_hook u_asl_cov_hook ();
bind asl_dre      asl_cov_hook u_asl_cov_hook ();
bind asl_fbrx     asl_cov_hook u_asl_cov_hook ();
bind asl_flt      asl_cov_hook u_asl_cov_hook ();
bind asl_gap      asl_cov_hook u_asl_cov_hook ();
bind asl_hash     asl_cov_hook u_asl_cov_hook ();
bind asl_lane_walk asl_cov_hook u_asl_cov_hook ();
bind asl_sel      asl_cov_hook u_asl_cov_hook ();
bind asl_skew     asl_cov_hook u_asl_cov_hook ();
