rtl/pkg/bbp_pkg.sv
rtl/if/bbp_regbus_if.sv
rtl/if/bbp_fe_if.sv
rtl/lib/bbp_sync.sv
rtl/lib/bbp_rst_sync.sv
rtl/lib/bbp_afifo.sv
rtl/lib/bbp_afifo_sva.sv
rtl/fe/bbp_fe.sv
rtl/fe/bbp_frontend.sv
rtl/fe/bbp_frontend_sva.sv
dv/units/frontend/tb_frontend.sv
