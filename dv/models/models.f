+incdir+dv/models
dv/models/tb_dram_pkg.sv
dv/models/tb_dfi_phy.sv
