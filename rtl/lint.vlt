`verilator_config
// package constants serve the units that need them; each unit uses only some
lint_off -rule UNUSEDPARAM -file "*rtl/ntw_pkg.sv"
// every port runs the same logic; the port number names the instance for checkers
lint_off -rule UNUSEDPARAM -file "*rtl/core/ntw_req_port.sv" -match "*PortId*"
// the synchronizer's last stage is the internal asynchronous reset, so its flops feed both kinds of input
lint_off -rule SYNCASYNCNET -file "*rtl/common/ntw_rst_sync.sv"
