`verilator_config

// Sizes and word layouts for tb_env.cpp and tb_root.cpp

// The pattern takes mg_node_store and its netlist stand-in,
// mg_standin_node_store. public_flat keeps the module inlined, so the RAM
// arrays stay where tb_root.cpp reaches them.
public_flat -module "mg_*node_store" -var "NODE_AW"
public_flat -module "mg_*node_store" -var "L0_BITS"
public_flat -module "mg_*node_store" -var "L1_BITS"
public_flat -module "mg_*node_store" -var "L2_BITS"
public_flat -module "mg_*node_store" -var "L3_BITS"
public_flat -module "mg_*node_store" -var "POOL_BITS"
public_flat -module "mg_*node_store" -var "SESS_BITS"
public_flat -module "mg_*node_store" -var "DATE_BITS"
public_flat -module "mg_*node_store" -var "WIN_BITS"
public_flat -module "mg_*node_store" -var "LIST_COUNT"
public_flat -module "mg_*node_store" -var "PAGE_SHIFT"
public_flat -module "mg_*node_store" -var "SUPER_SHIFT"
public_flat -module "mg_*node_store" -var "HYPER_SHIFT"
public_flat -module "mg_*node_store" -var "INFO_W"
public_flat -module "mg_*node_store" -var "ENTRY_W"
public_flat -module "mg_*node_store" -var "STATE_W"
public_flat -module "mg_*node_store" -var "LIST_W"
public_flat -module "mg_*node_store" -var "GEN_W"
public_flat -module "mg_*node_store" -var "CLASS_W"
public_flat -module "mg_*node_store" -var "KEY_W"
public_flat -module "mg_*node_store" -var "COUNT_W"
public_flat -module "mg_*node_store" -var "INFO_STATE_LSB"
public_flat -module "mg_*node_store" -var "INFO_LIST_LSB"
public_flat -module "mg_*node_store" -var "INFO_GEN_LSB"
public_flat -module "mg_*node_store" -var "INFO_CLASS_LSB"
public_flat -module "mg_*node_store" -var "INFO_KEY_LSB"
public_flat -module "mg_*node_store" -var "ENTRY_HEAD_LSB"
public_flat -module "mg_*node_store" -var "ENTRY_TAIL_LSB"
public_flat -module "mg_*node_store" -var "ENTRY_COUNT_LSB"
public_flat -module "mg_*node_store" -var "NODE_LINKED"
public_flat -module "mg_*node_store" -var "PTR_CODE_W"
public_flat -module "mg_*node_store" -var "INFO_CODE_W"
public_flat -module "mg_*node_store" -var "ENTRY_CODE_W"
