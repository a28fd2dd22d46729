dv/checkers/mg_audit_checker.sv
dv/checkers/mg_emitter_checker.sv
dv/checkers/mg_emitter_gen_checker.sv
dv/checkers/mg_frontend_checker.sv
dv/checkers/mg_list_checker.sv
dv/checkers/mg_regs_checker.sv
dv/checkers/mg_session_checker.sv
dv/checkers/mg_storage_checker.sv
dv/checkers/mg_tick_checker.sv
dv/checkers/mg_cover_checker.sv
dv/checkers/mg_queue_order_checker.sv
dv/checkers/mg_window_order_checker.sv
dv/checkers/mg_list_integrity_checker.sv
dv/checkers/mg_expiry_checker.sv
dv/checkers/mg_placement_checker.sv
