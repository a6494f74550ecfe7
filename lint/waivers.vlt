`verilator_config
// Lint waivers, each with its reason

// Channel payloads are packed buses; a unit reads only the fields it needs.
lint_off -rule UNUSEDSIGNAL -file "*" -match "*cfg_frame'*"
lint_off -rule UNUSEDSIGNAL -file "*" -match "*cfg_glb'*"

// The shared include file defines constants for every unit, and each unit uses a subset.
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'IJ2_*"

// Outputs a unit leaves unused are named with an empty connection, so the omission is visible.
lint_off -rule PINCONNECTEMPTY

// Signals named unused_* gather bits that are dropped on purpose, such as rounding bits.
lint_off -rule UNUSEDSIGNAL -file "*" -match "*'unused_*"

// The tier-2 modules share one table of sequencer states, and each decodes only its own states.
lint_off -rule UNUSEDPARAM -file "*ij2_t2_states.vh" -match "Parameter is not used: 'S_*"

// The codestream modules share one table of sequencer states and token fields, and each
// decodes only its own.
lint_off -rule UNUSEDPARAM -file "*ij2_cs_states.vh" -match "Parameter is not used: *"

// The hull builder's modules share one table of job word fields, and each reads only its own.
lint_off -rule UNUSEDPARAM -file "*ij2_pcrd_job.vh" -match "Parameter is not used: 'JOB_*"

// The register port has no privileged or secure accesses, so the protection bits are not used.
lint_off -rule UNUSEDSIGNAL -file "*" -match "*'s_axil_awprot'*"
lint_off -rule UNUSEDSIGNAL -file "*" -match "*'s_axil_arprot'*"

// The hull builder modules share one table of sequencer states and vertex fields, and each
// decodes only its own.
lint_off -rule UNUSEDPARAM -file "*ij2_pcrd_hull.vh" -match "Parameter is not used: *"
