`verilator_config

// Not measured
// Only the RTL counts, so the checkers, the bench tops, the dump module and
// the ASAP7 macro models get no line or branch counters. Their cover
// properties keep theirs, because coverage_off does not reach them.
coverage_off -file "*checkers/*.sv"
coverage_off -file "*unit/*.sv"
coverage_off -file "*coverage/mg_cov_dump.sv"
coverage_off -file "*ram/asap7/models/*.v"

// Constant functions
// These are called only in parameter and localparam expressions, so they run
// at elaboration and never in simulation. Verilator still gives their bodies
// points in every module that includes them. check.py fails when a range no
// longer starts at the function and ends at its endfunction.
coverage_off -file "*rtl/include/mg_func.vh" -lines 3-14
coverage_off -file "*rtl/include/mg_func.vh" -lines 17-25
coverage_off -file "*rtl/ram/asap7/mg_ram_1r1w.v" -lines 39-49

// SECDED mask builders
// Called only for the localparam check masks, so evaluated at elaboration
coverage_off -file "*rtl/mg_secded_enc.v" -lines 21-34
coverage_off -file "*rtl/mg_secded_enc.v" -lines 37-48
coverage_off -file "*rtl/mg_secded_dec.v" -lines 26-39
coverage_off -file "*rtl/mg_secded_dec.v" -lines 42-53

// Cascade state default
// Six of the eight te_state encodings are named, and te_state is only ever
// loaded with a named state, so the default item cannot be reached.
coverage_off -file "*rtl/mg_cascade.v" -lines 352-354
