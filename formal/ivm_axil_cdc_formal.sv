// ============================================================================
// ivm_axil_cdc_formal.sv
// Register bridge as read by the formal runs
// ============================================================================

// read_slang cannot read the implications at the end of ivm_axil_cdc, so the
// file is read with SYNTHESIS defined and those checks stay in simulation.
`define SYNTHESIS
`include "ivm_axil_cdc.sv"
`undef SYNTHESIS
