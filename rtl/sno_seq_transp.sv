// ============================================================================
// sno_seq_transp.sv : transparent pass and restore sweep control
// ============================================================================

module sno_seq_transp;
endmodule
