`verilator_config

// Let the harness read the sizes of the build from its configuration package
public -module "mfrb_cfg_pkg" -var "NUM_BEAMS"
public -module "mfrb_cfg_pkg" -var "NUM_CHANNELS"
public -module "mfrb_cfg_pkg" -var "NUM_DELAYS"
public -module "mfrb_cfg_pkg" -var "IN_FIFO_DEPTH"
public -module "mfrb_cfg_pkg" -var "GAP_QUEUE_DEPTH"
