`verilator_config

// each unit uses part of the shared d build package
lint_off -rule UNUSEDPARAM -file "*sea_devmem_pkg.sv"

// device memory is at most 64 GiB and a table line holds eight words, so the top
// address bits of responses and the low offset bits are not read
lint_off -rule UNUSEDSIGNAL -file "*sea_bias_cache.sv" -match "*'b_offset'*"

// AXI IDs beyond the slots in use and the low response bit carry nothing the unit needs
lint_off -rule UNUSEDSIGNAL -file "*sea_devmem_*.sv" -match "*'m_axi_*id'*"
lint_off -rule UNUSEDSIGNAL -file "*sea_devmem_*.sv" -match "*'m_axi_*resp'*"

// every master transfer is a single beat
lint_off -rule UNUSEDSIGNAL -file "*sea_devmem.sv" -match "*'m_axi_rlast'*"

// request and entry records carry fields each consumer reads in part
lint_off -rule UNUSEDSIGNAL -file "*sea_devmem_write.sv" -match "*'b_entry'*"
lint_off -rule UNUSEDSIGNAL -file "*sea_devmem_read.sv" -match "*'stage_entry'*"
lint_off -rule UNUSEDSIGNAL -file "*sea_bias.sv" -match "*'answer'*"
