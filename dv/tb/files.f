+incdir+dv/model
+incdir+dv/tb
dv/tb/bbp_tb_axil_if.sv
dv/tb/bbp_tb_axi_if.sv
dv/tb/bbp_tb_pins_if.sv
dv/tb/bbp_tb_pkg.sv
dv/tb/bbp_tb_top.sv
