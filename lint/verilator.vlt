`verilator_config

// assertions disable on reset, which Verilator counts as a synchronous use of rst_ni
lint_off -rule SYNCASYNCNET

// the package and the macro models are shared by every build, so some parameters are unused in one
lint_off -rule UNUSEDPARAM -file "*/rtl/bhm_pkg.sv"
