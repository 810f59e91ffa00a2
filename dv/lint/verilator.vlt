`verilator_config

// The macro models are for simulation only and are not part of the shipped build
lint_off -file "*dv/models/*"

// The package also carries constants for the testbench and the reference model
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/cal_pkg.sv"

// Every register is a full 32-bit word and access is not restricted, so the
// AXI4-Lite protection bits and the byte offset are not read
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/cal_axil_if.sv" -match "*'awprot'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/cal_axil_if.sv" -match "*'arprot'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/cal_axil_if.sv" -match "*'awaddr'[1:0]*"

// The field keeps the name the specification gives; only the C++ model renames it
lint_off -rule SYMRSVDWORD -file "*rtl/pkg/cal_pkg.sv" -match "*'abort'*"

// The flop FIFO's positions serve the command FIFO's poison flags; the lookup FIFOs leave them open
lint_off -rule PINCONNECTEMPTY -file "*rtl/lookup/*" -match "*'wr_ptr'"
lint_off -rule PINCONNECTEMPTY -file "*rtl/lookup/*" -match "*'rd_ptr'"
