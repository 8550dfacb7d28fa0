`verilator_config

// the package defines every format and register address of the block, and each build uses a part
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/agr_pkg.sv"

// the synchronizer's last stage is the asynchronous reset of the rest of the block by design
lint_off -rule SYNCASYNCNET -file "*rtl/common/agr_reset_sync.sv"

// the controller's side of the link map and its raise input are declared at the top level, and
// the controller does not take them yet
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/agr_router.sv" -match "*'map_op_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/agr_router.sv" -match "*'map_op_done'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/agr_router.sv" -match "*'map_op_field'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/agr_router.sv" -match "*'raise_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/agr_router.sv" -match "*'raise_epoch'*"
