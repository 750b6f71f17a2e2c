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

// the bank answers and accepts by entry index, whose width is the largest bank's
lint_off -rule UNUSEDSIGNAL -file "*sea_mshr_slice.sv" -match "*'answer_mshr'*"
lint_off -rule UNUSEDSIGNAL -file "*sea_mshr_slice.sv" -match "*'read_beat_mshr'*"

// bias is kept per page, so the line offset within the page is not read
lint_off -rule UNUSEDSIGNAL -file "*sea_bias_bank_if.sv" -match "*'lookup_line'*"
lint_off -rule UNUSEDSIGNAL -file "*sea_bias_devmem_if.sv" -match "*'host_lookup_line'*"

// a cancelled write frees its victim entry like any other done
lint_off -rule UNUSEDSIGNAL -file "*sea_devmem_bank_if.sv" -match "*'wr_done_cancelled'*"

// the registers refuse a flip command themselves (busy or outside the window) and keep their
// own busy bit, and the bias cache counters have no register
lint_off -rule UNUSEDSIGNAL -file "*sea_bias_regs_if.sv" -match "*'flip_refused'*"
lint_off -rule UNUSEDSIGNAL -file "*sea_bias_regs_if.sv" -match "*'flip_busy'*"
lint_off -rule UNUSEDSIGNAL -file "*sea_bias_regs_if.sv" -match "*'bias_hit'*"
lint_off -rule UNUSEDSIGNAL -file "*sea_bias_regs_if.sv" -match "*'bias_miss'*"

// the flip contexts' line operations have no bank input yet
lint_off -rule UNUSEDSIGNAL -file "*sea_bank_op_if.sv"
