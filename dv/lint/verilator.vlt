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

// The resolver's flop FIFOs leave the FIFO positions open as well
lint_off -rule PINCONNECTEMPTY -file "*rtl/nhr/lookup/*" -match "*'wr_ptr'"
lint_off -rule PINCONNECTEMPTY -file "*rtl/nhr/lookup/*" -match "*'rd_ptr'"

// The resolver admits every frame and builds its own header windows, so the engine checker's
// admission count, header jobs, overflow count and cause stay open. The data FIFO's full flag is
// never reached because the input ready counts every beat that can still be written.
lint_off -rule PINCONNECTEMPTY -file "*rtl/nhr/ingress/cal_nhr_ingress.sv"

// The window queue's overflow flag is never set and only the bound checker reads it
lint_off -rule UNUSEDSIGNAL -file "*rtl/nhr/ingress/cal_nhr_ingress_window.sv" -match "*'queue_lost'*"

// The resolver's build reads the ingress package only for the contract checker, so the
// parser's constants are unused there
lint_off -rule UNUSEDPARAM -file "*rtl/ingress/cal_ingress_pkg.sv"

// The resolver's packages also carry constants for the register header and the testbench.
// These four are only read there, because the shared sequencer sets the engine's flag bits and
// the counters take the cause codes.
lint_off -rule UNUSEDPARAM -file "*rtl/nhr/cal_nhr_pkg.sv" -match "*'NCNT_FORWARDED'*"
lint_off -rule UNUSEDPARAM -file "*rtl/nhr/cal_nhr_pkg.sv" -match "*'NERR_STAGE_LIMIT'*"
lint_off -rule UNUSEDPARAM -file "*rtl/nhr/cal_nhr_pkg.sv" -match "*'NERR_REFUSED_POISONED'*"
lint_off -rule UNUSEDPARAM -file "*rtl/nhr/cal_nhr_pkg.sv" -match "*'NERR_BAD_OPCODE'*"
lint_off -rule UNUSEDPARAM -file "*rtl/regs/cal_regs_pkg.sv"

// The hash key lists its label lanes from the top of the stack, as the CRC takes them
lint_off -rule ASCRANGE -file "*rtl/nhr/cal_nhr_pkg.sv"

// The resolver has no block base, so its build leaves the epoch interface's base unread
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/cal_epoch_if.sv" -match "*'base'*"
