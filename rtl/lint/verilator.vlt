`verilator_config

// Packages hold constants for the RTL and the testbenches, so one build leaves some unused
lint_off -rule UNUSEDPARAM -file "*_pkg.sv"

// The synchronizer output is the block's asynchronous reset and also data of its own chain
lint_off -rule SYNCASYNCNET -file "*rtl/common/tsk_rst_sync.sv"
