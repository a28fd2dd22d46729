-Irtl/include
rtl/mg_secded_enc.v
rtl/mg_secded_dec.v
rtl/mg_fns.v
rtl/mg_node_store.v
rtl/mg_slot_table.v
rtl/ram/sim/mg_ram_1r1w.v
dv/checkers/mg_storage_checker.sv
dv/unit/storage/tb_storage_size.sv
dv/unit/storage/tb_storage_top.sv
