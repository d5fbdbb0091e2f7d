`verilator_config

// assertions disable on reset, which Verilator counts as a synchronous use of rst_ni
lint_off -rule SYNCASYNCNET

// the package serves every build, so a build may leave some of its parameters unused
lint_off -rule UNUSEDPARAM -file "*bhm_pkg.sv"

// the parity helpers take a whole command record and leave out its own parity bit
lint_off -rule UNUSEDSIGNAL -file "*bhm_pkg.sv" -match "*'cmd'*"

// AXI cache, protection and QoS attributes are accepted and have no effect
lint_off -rule UNUSEDSIGNAL -file "*bhm_top.sv" -match "*s_axi_a?cache_i*"
lint_off -rule UNUSEDSIGNAL -file "*bhm_top.sv" -match "*s_axi_a?prot_i*"
lint_off -rule UNUSEDSIGNAL -file "*bhm_top.sv" -match "*s_axi_a?qos_i*"

// a record's address register leaves out its syndrome, which has a register of its own
lint_off -rule UNUSEDSIGNAL -file "*bhm_regs_ecc.sv" -match "*'record'*"
