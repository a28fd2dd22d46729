`verilator_config

// Not measured
// Only the RTL counts, so the checkers, the bench tops, the dump module and
// the ASAP7 macro models get no line or branch counters. Their cover
// properties keep theirs, because coverage_off does not reach them.
coverage_off -file "*checkers/*.sv"
coverage_off -file "*unit/*.sv"
coverage_off -file "*coverage/mg_cov_dump.sv"
coverage_off -file "*ram/asap7/models/*.v"

// Unreachable RTL
// A rule here is applied only where Verilator first reads the file, and so
// it misses the later includes of rtl/include/mg_func.vh. The constant
// functions there are switched off by pragmas in that file instead. The line ranges do not
// follow edits of the RTL, and check.py fails when one no longer spans its
// function or default item.

// Constant functions, called only for localparams and so run at elaboration
coverage_off -file "*rtl/ram/asap7/mg_ram_1r1w.v" -lines 39-49
coverage_off -file "*rtl/mg_secded_enc.v" -lines 21-34
coverage_off -file "*rtl/mg_secded_enc.v" -lines 37-48
coverage_off -file "*rtl/mg_secded_dec.v" -lines 26-39
coverage_off -file "*rtl/mg_secded_dec.v" -lines 42-53

// Cascade state default. Six of the eight te_state encodings are named, and
// te_state is only ever loaded with a named state.
coverage_off -file "*rtl/mg_cascade.v" -lines 352-354
