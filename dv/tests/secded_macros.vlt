`verilator_config
public_flat_rw -module "fakeram7_256x256" -var "mem"
public_flat_rw -module "fakeram7_64x256" -var "mem"
