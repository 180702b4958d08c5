// ============================================================================
// gate_public.vlt : VPI access for the gate-level bench
// ============================================================================
`verilator_config

// The netlist build turns off --public-flat-rw, which would keep every net of
// the netlist as its own variable. The tests only reach the ports of
// the bench, so those alone are made public.
public_flat_rw -module "tb_dual" -var "*"
