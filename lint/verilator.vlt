`verilator_config

// the package defines every format and register address of the block, and each build uses a part
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/agr_pkg.sv"

// the synchronizer's last stage is the asynchronous reset of the rest of the block by design
lint_off -rule SYNCASYNCNET -file "*rtl/common/agr_reset_sync.sv"

