// ============================================================================
// ivm_regs_formal.sv
// Register file as read by the formal runs
// ============================================================================

// read_slang cannot read the implications at the end of ivm_regs, so the
// file is read with SYNTHESIS defined and those checks stay in simulation.
`define SYNTHESIS
`include "ivm_regs_cal.sv"
`include "ivm_regs.sv"
`undef SYNTHESIS
