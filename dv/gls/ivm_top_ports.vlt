// ============================================================================
// ivm_top_ports.vlt
// Top ports visible to cocotb on the netlist
// ============================================================================

`verilator_config

public_flat_rw -module "ivm_top" -var "clk"
public_flat_rw -module "ivm_top" -var "rst_n"
public_flat_rw -module "ivm_top" -var "irq"
public_flat_rw -module "ivm_top" -var "s_axil_*"
public_flat_rw -module "ivm_top" -var "s_chan_*"
public_flat_rw -module "ivm_top" -var "s_layer_*"
public_flat_rw -module "ivm_top" -var "s_ant_*"
public_flat_rw -module "ivm_top" -var "m_layer_*"
public_flat_rw -module "ivm_top" -var "m_ant_*"
