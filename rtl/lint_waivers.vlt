`verilator_config

// The last column of a tiled array is narrower than the macro, so the upper
// bits of the macro read port have no load.
lint_off -rule UNUSEDSIGNAL -file "*rtl/lcc_ram_tile.v" -match "*'macro_rdata'*"

// Observation outputs (pool free count, calendar node count and the feedback
// window probe) are left open at the top on purpose; the testbenches read them
// hierarchically.
lint_off -rule PINCONNECTEMPTY -file "*rtl/lcc_top.v"

// Source 0 of the output merge uses valid and ready, so its credit bit has no
// load.
lint_off -rule UNUSEDSIGNAL -file "*rtl/lcc_top.v" -match "*'source_credit_ok'*"

// The store keeps 32-bit times, so it reads only the low half of the clock. A build
// with fewer than 8,192 connections reads only the low bits of the request's conn field.
lint_off -rule UNUSEDSIGNAL -file "*rtl/lcc_conn_store.v" -match "*'now_ns'[63:32]*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lcc_issue_queues.v" -match "*'s_enq_conn'[12:*"

// A class profile is passed whole, and each stage or clamp reads only its own fields.
lint_off -rule UNUSEDSIGNAL -file "*rtl/lcc_store_record_fields.v" -match "*'profile'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lcc_store_queue_fields.v" -match "*'profile'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lcc_store_feedback.v" -match "*'*profile*'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lcc_store_release.v" -match "*'*profile*'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lcc_store_window.v" -match "*'profile_*'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lcc_store_path_update.v" -match "*'profile_4'*"

// Some readers need only part of a group.
lint_off -rule UNUSEDSIGNAL -file "*rtl/lcc_store_datapath.v" -match "*'head_value'[*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lcc_store_feedback.v" -match "*'*_value'[*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lcc_store_release.v" -match "*'*_in'[*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lcc_store_release.v" -match "*'*_ident'[*"

// ENQ and REL pass the delay fields on unchanged and do not use their bounded srtt.
lint_off -rule UNUSEDSIGNAL -file "*rtl/lcc_store_record_fields.v" -match "*'delay_value'[191:168,127:104]*"

// Every field group has its own write port; the array takes the first group's port and
// the bound checker compares the others with it.
lint_off -rule UNUSEDSIGNAL -file "*rtl/lcc_store_record_fields.v" -match "*'*aux_write_*'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lcc_store_queue_fields.v" -match "*'*aux_write_*'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lcc_store_queue_fields.v" -match "*'pacing_aux_*'*"

// The maintenance pipeline reads a class profile whole, like the store.
lint_off -rule UNUSEDSIGNAL -file "*rtl/lcc_store_maint.v" -match "*'*profile*'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lcc_store_defs.vh" -match "*'profile'*"

// The intake's reject buffer never needs to know whether a second record
// waits in it, or what it holds, and of the ENQ buffer's second entry only
// its connection is read.
lint_off -rule PINCONNECTEMPTY -file "*rtl/lcc_admit.v" -match "*'behind*'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lcc_admit.v" -match "*'enq_behind_data'*"

// Of the request skid's second entry only the connection field is read.
lint_off -rule UNUSEDSIGNAL -file "*rtl/lcc_top.v" -match "*'request_behind_data'*"
