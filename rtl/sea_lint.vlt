`verilator_config

// the package holds the whole message set and register map; each build uses part of it
lint_off -rule UNUSEDPARAM -file "*sea_pkg.sv"

// device memory master and host requests are d build ports; the h build leaves their inputs open
lint_off -rule UNUSEDSIGNAL -file "*sea_top.sv" -match "*Signal is not used: 'm_axi_*"
lint_off -rule UNUSEDSIGNAL -file "*sea_top.sv" -match "*Signal is not used: 'h2d_req_*"
lint_off -rule UNUSEDSIGNAL -file "*sea_top.sv" -match "*Signal is not used: 'd2h_rsp_credit'"

// checkers take whole interfaces and internal buses and watch part of them
lint_off -rule UNUSEDSIGNAL -file "*rtl/check/*"

// the host agent routes grant data by the tag's bank field, so no bank reads it
lint_off -rule UNUSEDSIGNAL -file "*sea_lrsp_if.sv" -match "*'data_tag'[11:9]*"

// the h build has no device memory unit, so the host agent's side of this interface goes nowhere
lint_off -rule UNUSEDSIGNAL -file "*sea_hostmem_if.sv"
