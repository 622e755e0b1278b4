`verilator_config

// the package holds the constants of every unit and each build uses only some of them
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/dorl_pkg.sv"

// assertions sample rst_ni synchronously in "disable iff" while the flops reset asynchronously
lint_off -rule SYNCASYNCNET

// the generated table package holds constants for every ECC stage
lint_off -rule UNUSEDPARAM -file "*rtl/ecc/dorl_ecc_tbl_pkg.sv"

// the decode functions of a tracker entry read only some fields of its state
lint_off -rule UNUSEDSIGNAL -file "*rtl/slice/dorl_trk_entry_pkg.sv"
