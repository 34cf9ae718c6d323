`verilator_config

// Every unit includes the shared localparam files and uses only a part of
// them. Verilator matches waivers by the including module's file, so this
// waiver covers all files.
lint_off -rule UNUSEDPARAM

// The synchronizer's second flop drives the asynchronous reset of the whole
// engine, so its register is both clocked and used as an async reset.
lint_off -rule SYNCASYNCNET -file "*mdo_reset_sync.v"
