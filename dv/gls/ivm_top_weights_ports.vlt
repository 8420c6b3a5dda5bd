// ============================================================================
// ivm_top_weights_ports.vlt
// Top ports visible to cocotb on the netlist
// ============================================================================

`verilator_config

public_flat_rw -module "ivm_top_weights" -var "clk"
public_flat_rw -module "ivm_top_weights" -var "rst_n"
public_flat_rw -module "ivm_top_weights" -var "irq"
public_flat_rw -module "ivm_top_weights" -var "s_axil_*"
public_flat_rw -module "ivm_top_weights" -var "s_chan_*"
public_flat_rw -module "ivm_top_weights" -var "m_axi_*"
