+incdir+dv/tb
dv/tb/tb.vlt
dv/tb/sm_tb_pkg.sv
dv/tb/sm_axil_master.sv
dv/tb/sm_axi_mem.sv
dv/tb/sm_tb_chk.sv
dv/tb/tb_top.sv
