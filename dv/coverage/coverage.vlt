`verilator_config

// Only the RTL is measured, so the checkers, the bench tops, the dump module
// and the ASAP7 macro models get no line or branch counters. Their cover
// properties keep their counters.
coverage_off -file "*checkers/*.sv"
coverage_off -file "*unit/*.sv"
coverage_off -file "*coverage/mg_cov_dump.sv"
coverage_off -file "*ram/asap7/models/*.v"
