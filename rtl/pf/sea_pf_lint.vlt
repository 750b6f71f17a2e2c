`verilator_config

// the prefetch package serves both units, each using part of it
lint_off -rule UNUSEDPARAM -file "*sea_pf_pkg.sv"

// log codes keep three bits below the leading one, and the map test reads the page number only
lint_off -rule UNUSEDSIGNAL -file "*sea_pf_pkg.sv" -match "*'normalized'*"
lint_off -rule UNUSEDSIGNAL -file "*sea_pf_pkg.sv" -match "*'pointer'*"
lint_off -rule UNUSEDSIGNAL -file "*sea_pf_pkg.sv" -match "*'dev_offset'*"

// each unit reads its own fields of the shared control word
lint_off -rule UNUSEDSIGNAL -file "*rtl/pf/*" -match "*'cfg'*"

// one-hot grants and queue counts of the shared cells, where the units use the index outputs
lint_off -rule UNUSEDSIGNAL -file "*rtl/pf/*" -match "*Signal is not used: '*grant'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pf/*" -match "*'queue_count'*"

// the bank number is the low bits of the line
lint_off -rule UNUSEDSIGNAL -file "*sea_pf_stride_issue.sv" -match "*'line'*"
lint_off -rule UNUSEDSIGNAL -file "*sea_pf_walker.sv" -match "*'line'*"

// read by the bound checkers
lint_off -rule UNUSEDSIGNAL -file "*sea_pf_stride.sv" -match "*'engine_state'*"
lint_off -rule UNUSEDSIGNAL -file "*sea_pf_stride.sv" -match "*'engine_stream'*"
lint_off -rule UNUSEDSIGNAL -file "*sea_pf_stride.sv" -match "*'ahead'*"
lint_off -rule UNUSEDSIGNAL -file "*sea_pf_stride.sv" -match "*'pf_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*sea_pf_stride.sv" -match "*'pf_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*sea_pf_stride.sv" -match "*'pf_req'*"
lint_off -rule UNUSEDSIGNAL -file "*sea_pf_walker.sv" -match "*'frontier_count'*"
lint_off -rule UNUSEDSIGNAL -file "*sea_pf_walker.sv" -match "*'pf_push_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*sea_pf_walker.sv" -match "*'hint_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*sea_pf_walker.sv" -match "*'hint_ready'*"

// the state stage needs the event's kind, stream and line, not its source
lint_off -rule UNUSEDSIGNAL -file "*sea_pf_stride.sv" -match "*'t2_event'*"

// the registered minimum keeps the index only
lint_off -rule UNUSEDSIGNAL -file "*sea_pf_min_tree.sv" -match "*'top_min'*"

// answers reach a walk already routed by the walker field
lint_off -rule UNUSEDSIGNAL -file "*sea_pf_walk.sv" -match "*'answer_tag'*"

// pointer words are eight-byte aligned
lint_off -rule UNUSEDSIGNAL -file "*sea_pf_walk.sv" -match "*'candidate_address'*"
