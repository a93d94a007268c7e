// Coverage writer for the coverage builds of the harness

// The harness never calls the coverage writer itself, so this module does it
// from a final block, which runs when the harness deletes the model. The file
// name comes from +verilator+coverage+file+.
module csd_tb_cov;
  final $c("vlSymsp->_vm_contextp__->coveragep()->write();");
endmodule

bind `CSD_COV_TOP csd_tb_cov u_csd_tb_cov ();
