`verilator_config

// the address helpers of the shared package are only partly used by the ecc modules
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/dorl_pkg.sv"

// each ecc module reads only its own tables from the generated package
lint_off -rule UNUSEDPARAM -file "*rtl/ecc/dorl_ecc_tbl_pkg.sv"
