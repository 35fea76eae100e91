// Coverage dump for the top harness build
//
// The harness owns its VerilatedContext and never writes coverage, so this module is bound into
// tsk_top and writes the context's counters when the model runs its final blocks. The file is
// coverage.dat in the working folder, or for a block of a chip test coverage_A.dat to
// coverage_D.dat, as the harness names it.
module tsk_cov_write;
  final $c("vlSymsp->_vm_contextp__->coveragep()->write();");
endmodule

bind tsk_top tsk_cov_write u_cov_write ();
