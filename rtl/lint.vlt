`verilator_config

// Every unit includes the shared localparam files and uses only a part of
// them. Verilator matches waivers by the including module's file, so this
// waiver covers all files.
lint_off -rule UNUSEDPARAM
